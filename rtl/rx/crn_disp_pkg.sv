// Dispatcher buffer states

package crn_disp_pkg;

  typedef enum logic [3:0] {
    BUF_FREE        = 4'd0,
    BUF_LOADING     = 4'd1,
    BUF_LOADED      = 4'd2,
    BUF_DECODING    = 4'd3,
    BUF_UNLOAD_WAIT = 4'd4,
    BUF_UNLOADING   = 4'd5,
    BUF_DONE        = 4'd6,
    BUF_COPY_WAIT   = 4'd7,
    BUF_COPY_OUT    = 4'd8,
    BUF_COPY_IN     = 4'd9
  } buf_state_e;

  typedef enum logic [1:0] {
    KILL_IDLE = 2'd0,
    KILL_ASK  = 2'd1,
    KILL_SENT = 2'd2
  } kill_state_e;

endpackage
