// APB4 register block

module crn_regs
  import crn_pkg::*;
#(
    parameter int NUM_CORES = 4,
    parameter int LANES = 256,
    parameter bit ENABLE_ENCODER = 1'b1,
    parameter bit ENABLE_ARQ = 1'b1,
    parameter bit ENABLE_STATS = 1'b1,
    localparam int LOG2_W = 4,
    localparam int IRQ_W = 20,
    localparam int COUNT_W = 8,
    localparam int TIMER_W = 24,
    localparam int LOG_COUNT_W = 5,
    localparam int STAMP_W = 48,
    localparam int ROB_COUNT_W = 6,
    localparam int CORE_MASK_W = 4,
    localparam int STAT_W = 48
) (
    input logic clk,
    input logic rst_n,

    // APB4 subordinate
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    // Protection attributes are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic [APB_DATA_W-1:0] apb_prdata,

    // Ring configuration
    output logic       [NUM_RINGS-1:0][AXI_ADDR_W-1:0] regs_ring_desc_base,
    output ring_type_e [NUM_RINGS-1:0]                 regs_ring_type,
    output logic       [NUM_RINGS-1:0][    LOG2_W-1:0] regs_ring_log2,
    output logic       [NUM_RINGS-1:0][AXI_ADDR_W-1:0] regs_cq_base,
    output logic       [NUM_RINGS-1:0][    LOG2_W-1:0] regs_cq_log2,
    output logic       [NUM_RINGS-1:0][   COUNT_W-1:0] regs_irq_coalesce_count,
    output logic       [NUM_RINGS-1:0][   TIMER_W-1:0] regs_irq_coalesce_timer,

    // Ring commands, one-cycle pulses sharing one index value
    output logic [ NUM_RINGS-1:0] regs_ring_enable_wr,
    output logic                  regs_ring_enable,
    output logic [ NUM_RINGS-1:0] regs_ring_abort,
    output logic [ NUM_RINGS-1:0] regs_ring_producer_wr,
    output logic [ NUM_RINGS-1:0] regs_ring_consumer_wr,
    output logic [ NUM_RINGS-1:0] regs_cq_head_wr,
    output logic [ NUM_RINGS-1:0] regs_cq_tail_wr,
    output logic [RING_IDX_W-1:0] regs_ring_index,

    // Ring status
    input ring_state_e [NUM_RINGS-1:0]                  ring_state,
    input logic        [NUM_RINGS-1:0]                  ring_regs_error_seen,
    input logic        [NUM_RINGS-1:0][ RING_IDX_W-1:0] ring_regs_producer,
    input logic        [NUM_RINGS-1:0][ RING_IDX_W-1:0] ring_regs_consumer,
    input logic        [NUM_RINGS-1:0][ RING_IDX_W-1:0] cq_regs_head,
    input logic        [NUM_RINGS-1:0][ RING_IDX_W-1:0] cq_regs_tail,
    input logic        [NUM_RINGS-1:0][ROB_COUNT_W-1:0] rob_ring_count,
    input logic        [NUM_RINGS-1:0]                  ingr_regs_drop,

    // Interrupts
    output logic [IRQ_W-1:0] regs_irq_clear,
    output logic [IRQ_W-1:0] regs_irq_enable,
    input  logic [IRQ_W-1:0] irq_regs_status,

    // Fault log
    output logic                           regs_log_pop,
    output logic                           regs_log_clear_overflow,
    input  logic         [LOG_COUNT_W-1:0] log_regs_count,
    input  logic                           log_regs_overflow,
    input  logic         [           15:0] log_regs_lost,
    input  logic         [    STAMP_W-1:0] log_regs_stamp,
    input  fault_event_t                   log_regs_fault,

    // Code table
    output logic          [  CODE_ID_W-1:0] regs_code_sel,
    output code_params_t                    regs_code_stage,
    output logic                            regs_code_commit,
    output logic                            regs_code_invalidate,
    input  logic                            code_regs_busy,
    input  check_result_e                   code_regs_result,
    input  logic          [ENTRY_CNT_W-1:0] code_regs_entry,
    input  logic          [  NUM_CODES-1:0] code_regs_valid,
    input  logic          [ APB_DATA_W-1:0] code_regs_info,

    // Code pool window
    output logic                    regs_pool_req_valid,
    output logic                    regs_pool_req_write,
    output logic [POOL_ENTRY_W-1:0] regs_pool_req_addr,
    output logic [ENTRY_DATA_W-1:0] regs_pool_req_wdata,
    input  logic                    pool_regs_rsp_valid,
    input  logic [ENTRY_DATA_W-1:0] pool_regs_rsp_rdata,
    input  logic                    pool_regs_rsp_refused,
    input  logic                    pool_regs_rsp_corrected,
    input  logic                    pool_regs_rsp_uncorrectable,
    input  logic [            15:0] pool_regs_corrected_count,

    // Core service
    output logic [CORE_MASK_W-1:0] regs_disp_core_return,
    output logic [CORE_MASK_W-1:0] regs_disp_core_remove,
    input  logic [CORE_MASK_W-1:0] disp_regs_in_service,
    input  logic [CORE_MASK_W-1:0] disp_regs_busy,
    input  logic [ APB_DATA_W-1:0] disp_regs_fault_counts,
    output logic [            7:0] regs_disp_fault_limit,
    output logic [           23:0] regs_disp_watchdog,

    // Statistics
    output logic              regs_stats_snap,
    output logic [       7:0] regs_stats_sel,
    input  logic [STAT_W-1:0] stats_regs_value
);

  typedef enum logic [1:0] {
    ACC_IDLE   = 2'd0,
    ACC_DECODE = 2'd1,
    ACC_POOL   = 2'd2,
    ACC_RESP   = 2'd3
  } access_state_e;

  localparam logic [6:0] RING_PAGE = REG_RING_BASE[APB_ADDR_W-1:9];
  localparam int OFFSET_W = 6;
  localparam int DESC_ALIGN = 5;

  // Access pipeline
  access_state_e                                             state_q;
  logic          [  APB_ADDR_W-1:0]                          addr_s1;
  logic                                                      write_s1;
  logic          [  APB_DATA_W-1:0]                          wdata_s1;
  logic                                                      strb_ok_s1;
  logic          [  APB_DATA_W-1:0]                          rdata_q;
  logic                                                      slverr_q;

  // Decode of the captured access
  logic                                                      is_ring;
  logic          [      RING_W-1:0]                          ring_sel;
  logic          [    OFFSET_W-1:0]                          offset;
  logic                                                      ring_idle;
  logic                                                      hit;
  logic                                                      refuse;
  logic                                                      pool_access;
  logic          [  APB_DATA_W-1:0]                          rdata;
  logic                                                      do_write;
  logic                                                      producer_over;
  logic                                                      config_bad;
  logic          [  RING_IDX_W-1:0]                          posted;

  // Stored registers
  logic          [       IRQ_W-1:0]                          irq_enable_q;
  logic          [             7:0]                          fault_limit_q;
  logic          [            23:0]                          watchdog_q;
  logic          [             7:0]                          stats_sel_q;
  logic          [   CODE_ID_W-1:0]                          code_sel_q;
  logic          [         Z_W-1:0]                          code_z_q;
  logic          [        NB_W-1:0]                          code_nb_q;
  logic          [        MB_W-1:0]                          code_mb_q;
  logic          [POOL_ENTRY_W-1:0]                          code_base_q;
  logic          [ ENTRY_CNT_W-1:0]                          code_count_q;
  logic          [       POS_W-1:0]                          code_shorten_q;
  logic          [       POS_W-1:0]                          code_puncture_q;
  logic                                                      code_crc_q;
  logic          [   2*WEIGHTS-1:0]                          code_weights_q;
  logic          [POOL_ENTRY_W-1:0]                          pool_addr_q;
  logic                                                      pool_increment_q;
  logic                                                      pool_corrected_q;
  logic                                                      pool_uncorrectable_q;

  logic          [   NUM_RINGS-1:0][AXI_ADDR_W-1:DESC_ALIGN] desc_base_q;
  logic          [   NUM_RINGS-1:0][AXI_ADDR_W-1:DESC_ALIGN] cq_base_q;
  ring_type_e    [   NUM_RINGS-1:0]                          ring_type_q;
  logic          [   NUM_RINGS-1:0][             LOG2_W-1:0] ring_log2_q;
  logic          [   NUM_RINGS-1:0][             LOG2_W-1:0] cq_log2_q;
  logic          [   NUM_RINGS-1:0]                          enable_q;
  logic          [   NUM_RINGS-1:0][            COUNT_W-1:0] coalesce_count_q;
  logic          [   NUM_RINGS-1:0][            TIMER_W-1:0] coalesce_timer_q;
  logic          [   NUM_RINGS-1:0][         APB_DATA_W-1:0] drops_q;

  // Capability value of this build
  localparam logic [APB_DATA_W-1:0] CAPABILITY = {
    13'd0, ENABLE_STATS, ENABLE_ARQ, ENABLE_ENCODER, 3'd0, 9'(LANES), 1'b0, 3'(NUM_CORES)
  };

  // Split the captured address
  assign is_ring = (addr_s1[APB_ADDR_W-1:9] == RING_PAGE);
  assign ring_sel = addr_s1[8:6];
  assign offset = addr_s1[OFFSET_W-1:0];
  assign ring_idle = (ring_state[ring_sel] == RING_DISABLED)
      || (ring_state[ring_sel] == RING_STOPPED);

  // PRODUCER may post at most the ring size
  assign posted = wdata_s1[RING_IDX_W-1:0] - ring_regs_consumer[ring_sel];
  assign producer_over = {1'b0, posted} > ((RING_IDX_W + 1)'(1) << ring_log2_q[ring_sel]);

  // Enabling needs a ring type and both sizes in range
  assign config_bad = (ring_type_q[ring_sel] == RING_TYPE_RSVD)
      || (ring_log2_q[ring_sel] == '0) || (ring_log2_q[ring_sel] > LOG2_W'(RING_LOG2_MAX))
      || (cq_log2_q[ring_sel] == '0) || (cq_log2_q[ring_sel] > LOG2_W'(RING_LOG2_MAX));

  // Decode, read mux and refusals
  always_comb begin
    hit = 1'b0;
    refuse = 1'b0;
    pool_access = 1'b0;
    rdata = '0;
    if (is_ring) begin
      unique case (offset)
        RING_DESC_BASE_LO: begin
          hit = 1'b1;
          rdata = {desc_base_q[ring_sel][31:DESC_ALIGN], {DESC_ALIGN{1'b0}}};
          refuse = write_s1 && !ring_idle;
        end
        RING_DESC_BASE_HI: begin
          hit = 1'b1;
          rdata = 32'(desc_base_q[ring_sel][AXI_ADDR_W-1:32]);
          refuse = write_s1 && !ring_idle;
        end
        RING_CONFIG: begin
          hit = 1'b1;
          rdata[1:0] = ring_type_q[ring_sel];
          rdata[11:8] = ring_log2_q[ring_sel];
          rdata[19:16] = cq_log2_q[ring_sel];
          refuse = write_s1 && !ring_idle;
        end
        RING_CONTROL: begin
          hit = 1'b1;
          rdata[0] = enable_q[ring_sel];
          refuse = write_s1 && ring_idle && wdata_s1[0] && config_bad;
        end
        RING_PRODUCER: begin
          hit = 1'b1;
          rdata = 32'(ring_regs_producer[ring_sel]);
          refuse = write_s1 && producer_over;
        end
        RING_CONSUMER: begin
          hit = 1'b1;
          rdata = 32'(ring_regs_consumer[ring_sel]);
          refuse = write_s1 && !ring_idle;
        end
        RING_CQ_BASE_LO: begin
          hit = 1'b1;
          rdata = {cq_base_q[ring_sel][31:DESC_ALIGN], {DESC_ALIGN{1'b0}}};
          refuse = write_s1 && !ring_idle;
        end
        RING_CQ_BASE_HI: begin
          hit = 1'b1;
          rdata = 32'(cq_base_q[ring_sel][AXI_ADDR_W-1:32]);
          refuse = write_s1 && !ring_idle;
        end
        RING_CQ_HEAD: begin
          hit   = 1'b1;
          rdata = 32'(cq_regs_head[ring_sel]);
        end
        RING_CQ_TAIL: begin
          hit = 1'b1;
          rdata = 32'(cq_regs_tail[ring_sel]);
          refuse = write_s1 && !ring_idle;
        end
        RING_STATUS: begin
          hit = 1'b1;
          rdata[2:0] = ring_state[ring_sel];
          rdata[4] = ring_regs_error_seen[ring_sel];
          rdata[13:8] = rob_ring_count[ring_sel];
        end
        RING_COALESCE: begin
          hit   = 1'b1;
          rdata = {coalesce_timer_q[ring_sel], coalesce_count_q[ring_sel]};
        end
        RING_DROPS: begin
          hit   = 1'b1;
          rdata = drops_q[ring_sel];
        end
        default: hit = 1'b0;
      endcase
    end else begin
      unique case (addr_s1)
        REG_ID: begin
          hit   = 1'b1;
          rdata = CRN_ID_VALUE;
        end
        REG_VERSION: begin
          hit   = 1'b1;
          rdata = CRN_VERSION_VALUE;
        end
        REG_CAPABILITY: begin
          hit   = 1'b1;
          rdata = CAPABILITY;
        end
        REG_IRQ_STATUS: begin
          hit   = 1'b1;
          rdata = 32'(irq_regs_status);
        end
        REG_IRQ_ENABLE: begin
          hit   = 1'b1;
          rdata = 32'(irq_enable_q);
        end
        REG_CORE_STATUS: begin
          hit = 1'b1;
          rdata[3:0] = disp_regs_in_service;
          rdata[11:8] = disp_regs_busy;
        end
        REG_CORE_CMD, REG_LOG_POP, REG_STATS_SNAP, REG_CODE_COMMIT: begin
          hit = 1'b1;
          refuse = write_s1 && (addr_s1 == REG_CODE_COMMIT) && wdata_s1[0] && code_regs_busy;
        end
        REG_FAULT_LIMIT: begin
          hit   = 1'b1;
          rdata = 32'(fault_limit_q);
        end
        REG_WATCHDOG: begin
          hit   = 1'b1;
          rdata = 32'(watchdog_q);
        end
        REG_CORE_FAULTS: begin
          hit   = 1'b1;
          rdata = disp_regs_fault_counts;
        end
        REG_LOG_STATUS: begin
          hit = 1'b1;
          rdata[4:0] = log_regs_count;
          rdata[8] = log_regs_overflow;
          rdata[31:16] = log_regs_lost;
        end
        REG_LOG_DATA0: begin
          hit   = 1'b1;
          rdata = log_regs_stamp[31:0];
        end
        REG_LOG_DATA1: begin
          hit = 1'b1;
          rdata[3:0] = log_regs_fault.kind;
          rdata[6:4] = log_regs_fault.source;
          rdata[9:8] = log_regs_fault.core;
          rdata[14:12] = log_regs_fault.ring;
          rdata[31:16] = log_regs_fault.desc_index;
        end
        REG_LOG_DATA2: begin
          hit   = 1'b1;
          rdata = {log_regs_stamp[STAMP_W-1:32], log_regs_fault.addr};
        end
        REG_LOG_DATA3: begin
          hit      = 1'b1;
          rdata[0] = log_regs_fault.repeat_fault;
        end
        REG_STATS_SEL: begin
          hit   = 1'b1;
          rdata = 32'(stats_sel_q);
        end
        REG_STATS_LO: begin
          hit   = 1'b1;
          rdata = stats_regs_value[31:0];
        end
        REG_STATS_HI: begin
          hit   = 1'b1;
          rdata = 32'(stats_regs_value[STAT_W-1:32]);
        end
        REG_CODE_SEL: begin
          hit   = 1'b1;
          rdata = 32'(code_sel_q);
        end
        REG_CODE_GEOM: begin
          hit = 1'b1;
          rdata[8:0] = code_z_q;
          rdata[23:16] = code_nb_q;
          rdata[29:24] = code_mb_q;
        end
        REG_CODE_REGION: begin
          hit = 1'b1;
          rdata[13:0] = code_base_q;
          rdata[25:16] = code_count_q;
        end
        REG_CODE_SHORTEN: begin
          hit   = 1'b1;
          rdata = 32'(code_shorten_q);
        end
        REG_CODE_PUNCTURE: begin
          hit   = 1'b1;
          rdata = 32'(code_puncture_q);
        end
        REG_CODE_FLAGS: begin
          hit = 1'b1;
          rdata[0] = code_crc_q;
        end
        REG_CODE_WEIGHTS: begin
          hit   = 1'b1;
          rdata = code_weights_q;
        end
        REG_CODE_STATUS: begin
          hit = 1'b1;
          rdata[0] = code_regs_busy;
          rdata[7:4] = code_regs_result;
          rdata[25:16] = code_regs_entry;
        end
        REG_CODE_VALID: begin
          hit   = 1'b1;
          rdata = 32'(code_regs_valid);
        end
        REG_CODE_INFO: begin
          hit   = 1'b1;
          rdata = code_regs_info;
        end
        REG_POOL_ADDR: begin
          hit = 1'b1;
          rdata[13:0] = pool_addr_q;
          rdata[31] = pool_increment_q;
        end
        REG_POOL_DATA: begin
          hit = 1'b1;
          pool_access = !write_s1 || strb_ok_s1;
        end
        REG_POOL_STATUS: begin
          hit = 1'b1;
          rdata[15:0] = pool_regs_corrected_count;
          rdata[16] = pool_corrected_q;
          rdata[17] = pool_uncorrectable_q;
        end
        default: hit = 1'b0;
      endcase
    end
  end

  assign do_write = (state_q == ACC_DECODE) && write_s1 && hit && strb_ok_s1 && !refuse;

  // Access sequence, read data registered for timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ACC_IDLE;
      addr_s1 <= '0;
      write_s1 <= 1'b0;
      wdata_s1 <= '0;
      strb_ok_s1 <= 1'b0;
      rdata_q <= '0;
      slverr_q <= 1'b0;
      regs_pool_req_valid <= 1'b0;
      regs_pool_req_write <= 1'b0;
      regs_pool_req_addr <= '0;
      regs_pool_req_wdata <= '0;
    end else begin
      unique case (state_q)
        ACC_IDLE: begin
          if (apb_psel && apb_penable) begin
            addr_s1 <= apb_paddr;
            write_s1 <= apb_pwrite;
            wdata_s1 <= apb_pwdata;
            strb_ok_s1 <= (apb_pstrb == '1);
            state_q <= ACC_DECODE;
          end
        end
        ACC_DECODE: begin
          rdata_q  <= write_s1 ? '0 : rdata;
          slverr_q <= !hit || refuse || (write_s1 && !strb_ok_s1);
          if (pool_access) begin
            regs_pool_req_valid <= 1'b1;
            regs_pool_req_write <= write_s1;
            regs_pool_req_addr <= pool_addr_q;
            regs_pool_req_wdata <= wdata_s1[ENTRY_DATA_W-1:0];
            state_q <= ACC_POOL;
          end else begin
            state_q <= ACC_RESP;
          end
        end
        ACC_POOL: begin
          if (pool_regs_rsp_valid) begin
            regs_pool_req_valid <= 1'b0;
            rdata_q <= regs_pool_req_write ? '0 : 32'(pool_regs_rsp_rdata);
            slverr_q <= pool_regs_rsp_refused;
            state_q <= ACC_RESP;
          end
        end
        ACC_RESP: begin
          state_q <= ACC_IDLE;
        end
        default: state_q <= ACC_IDLE;
      endcase
    end
  end

  assign apb_pready  = (state_q == ACC_RESP);
  assign apb_prdata  = rdata_q;
  assign apb_pslverr = slverr_q && apb_pready;

  // Global register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
      fault_limit_q <= 8'd4;
      watchdog_q <= 24'h04_0000;
      stats_sel_q <= '0;
      code_sel_q <= '0;
      code_z_q <= '0;
      code_nb_q <= '0;
      code_mb_q <= '0;
      code_base_q <= '0;
      code_count_q <= '0;
      code_shorten_q <= '0;
      code_puncture_q <= '0;
      code_crc_q <= 1'b0;
      code_weights_q <= '0;
      pool_addr_q <= '0;
      pool_increment_q <= 1'b0;
    end else begin
      if (do_write && !is_ring) begin
        unique case (addr_s1)
          REG_IRQ_ENABLE: irq_enable_q <= wdata_s1[IRQ_W-1:0];
          REG_FAULT_LIMIT: fault_limit_q <= wdata_s1[7:0];
          REG_WATCHDOG: watchdog_q <= wdata_s1[23:0];
          REG_STATS_SEL: if (ENABLE_STATS) stats_sel_q <= wdata_s1[7:0];
          REG_CODE_SEL: code_sel_q <= wdata_s1[CODE_ID_W-1:0];
          REG_CODE_GEOM: begin
            code_z_q  <= wdata_s1[8:0];
            code_nb_q <= wdata_s1[23:16];
            code_mb_q <= wdata_s1[29:24];
          end
          REG_CODE_REGION: begin
            code_base_q  <= wdata_s1[13:0];
            code_count_q <= wdata_s1[25:16];
          end
          REG_CODE_SHORTEN: code_shorten_q <= wdata_s1[15:0];
          REG_CODE_PUNCTURE: code_puncture_q <= wdata_s1[15:0];
          REG_CODE_FLAGS: code_crc_q <= wdata_s1[0];
          REG_CODE_WEIGHTS: code_weights_q <= wdata_s1;
          REG_POOL_ADDR: begin
            pool_addr_q <= wdata_s1[13:0];
            pool_increment_q <= wdata_s1[31];
          end
          default: ;
        endcase
      end

      // Step the window after every pool access
      if (state_q == ACC_POOL && pool_regs_rsp_valid && pool_increment_q) begin
        pool_addr_q <= pool_addr_q + 1'b1;
      end
    end
  end

  // Last pool read flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_corrected_q <= 1'b0;
      pool_uncorrectable_q <= 1'b0;
    end else if (state_q == ACC_POOL && pool_regs_rsp_valid && !regs_pool_req_write) begin
      pool_corrected_q <= pool_regs_rsp_corrected;
      pool_uncorrectable_q <= pool_regs_rsp_uncorrectable;
    end
  end

  // Command pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_clear <= '0;
      regs_log_pop <= 1'b0;
      regs_log_clear_overflow <= 1'b0;
      regs_code_commit <= 1'b0;
      regs_code_invalidate <= 1'b0;
      regs_disp_core_return <= '0;
      regs_disp_core_remove <= '0;
      regs_stats_snap <= 1'b0;
    end else begin
      regs_irq_clear <= '0;
      regs_log_pop <= 1'b0;
      regs_log_clear_overflow <= 1'b0;
      regs_code_commit <= 1'b0;
      regs_code_invalidate <= 1'b0;
      regs_disp_core_return <= '0;
      regs_disp_core_remove <= '0;
      regs_stats_snap <= 1'b0;
      if (do_write && !is_ring) begin
        unique case (addr_s1)
          REG_IRQ_STATUS: regs_irq_clear <= wdata_s1[IRQ_W-1:0];
          REG_LOG_POP: begin
            regs_log_pop <= wdata_s1[0];
            regs_log_clear_overflow <= wdata_s1[1];
          end
          REG_CODE_COMMIT: begin
            regs_code_commit <= wdata_s1[0];
            regs_code_invalidate <= wdata_s1[1];
          end
          REG_CORE_CMD: begin
            regs_disp_core_return <= wdata_s1[3:0];
            regs_disp_core_remove <= wdata_s1[11:8];
          end
          REG_STATS_SNAP: regs_stats_snap <= ENABLE_STATS && wdata_s1[0];
          default: ;
        endcase
      end
    end
  end

  // Ring register writes and command pulses
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic ring_write;
    assign ring_write = do_write && is_ring && (ring_sel == RING_W'(r));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        desc_base_q[r] <= '0;
        cq_base_q[r] <= '0;
        ring_type_q[r] <= RING_RX_LINE;
        ring_log2_q[r] <= '0;
        cq_log2_q[r] <= '0;
        enable_q[r] <= 1'b0;
        coalesce_count_q[r] <= '0;
        coalesce_timer_q[r] <= '0;
        regs_ring_enable_wr[r] <= 1'b0;
        regs_ring_abort[r] <= 1'b0;
        regs_ring_producer_wr[r] <= 1'b0;
        regs_ring_consumer_wr[r] <= 1'b0;
        regs_cq_head_wr[r] <= 1'b0;
        regs_cq_tail_wr[r] <= 1'b0;
      end else begin
        regs_ring_enable_wr[r] <= ring_write && (offset == RING_CONTROL);
        regs_ring_abort[r] <= ring_write && (offset == RING_CONTROL) && wdata_s1[1];
        regs_ring_producer_wr[r] <= ring_write && (offset == RING_PRODUCER);
        regs_ring_consumer_wr[r] <= ring_write && (offset == RING_CONSUMER);
        regs_cq_head_wr[r] <= ring_write && (offset == RING_CQ_HEAD);
        regs_cq_tail_wr[r] <= ring_write && (offset == RING_CQ_TAIL);
        if (ring_write) begin
          unique case (offset)
            RING_DESC_BASE_LO: desc_base_q[r][31:DESC_ALIGN] <= wdata_s1[31:DESC_ALIGN];
            RING_DESC_BASE_HI: desc_base_q[r][AXI_ADDR_W-1:32] <= wdata_s1[15:0];
            RING_CONFIG: begin
              ring_type_q[r] <= ring_type_e'(wdata_s1[1:0]);
              ring_log2_q[r] <= wdata_s1[11:8];
              cq_log2_q[r]   <= wdata_s1[19:16];
            end
            RING_CONTROL: enable_q[r] <= wdata_s1[0];
            RING_CQ_BASE_LO: cq_base_q[r][31:DESC_ALIGN] <= wdata_s1[31:DESC_ALIGN];
            RING_CQ_BASE_HI: cq_base_q[r][AXI_ADDR_W-1:32] <= wdata_s1[15:0];
            RING_COALESCE: begin
              coalesce_count_q[r] <= wdata_s1[COUNT_W-1:0];
              coalesce_timer_q[r] <= wdata_s1[APB_DATA_W-1:COUNT_W];
            end
            default: ;
          endcase
        end
      end
    end

    // Count dropped line frames, saturating
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) drops_q[r] <= '0;
      else if (ingr_regs_drop[r] && drops_q[r] != '1) drops_q[r] <= drops_q[r] + 1'b1;
    end

    assign regs_ring_desc_base[r] = {desc_base_q[r], {DESC_ALIGN{1'b0}}};
    assign regs_cq_base[r] = {cq_base_q[r], {DESC_ALIGN{1'b0}}};
  end

  // Shared command data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ring_index  <= '0;
      regs_ring_enable <= 1'b0;
    end else if (do_write && is_ring) begin
      regs_ring_index  <= wdata_s1[RING_IDX_W-1:0];
      regs_ring_enable <= wdata_s1[0];
    end
  end

  assign regs_ring_type = ring_type_q;
  assign regs_ring_log2 = ring_log2_q;
  assign regs_cq_log2 = cq_log2_q;
  assign regs_irq_coalesce_count = coalesce_count_q;
  assign regs_irq_coalesce_timer = coalesce_timer_q;
  assign regs_irq_enable = irq_enable_q;
  assign regs_disp_fault_limit = fault_limit_q;
  assign regs_disp_watchdog = watchdog_q;
  assign regs_code_sel = code_sel_q;
  assign regs_stats_sel = stats_sel_q;

  // Staging registers as code parameters, the validator fills the parity fields
  always_comb begin
    regs_code_stage = '0;
    regs_code_stage.code_id = code_sel_q;
    regs_code_stage.z = code_z_q;
    regs_code_stage.n_b = code_nb_q;
    regs_code_stage.m_b = code_mb_q;
    regs_code_stage.base = code_base_q;
    regs_code_stage.count = code_count_q;
    regs_code_stage.shorten = code_shorten_q;
    regs_code_stage.puncture = code_puncture_q;
    regs_code_stage.crc_en = code_crc_q;
    regs_code_stage.weights = code_weights_q;
  end

endmodule
