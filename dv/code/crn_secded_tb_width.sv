// SECDED pair under test at one width

module crn_secded_tb_width #(
    parameter int DATA_W = 26
);

  localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
  localparam int CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_data_in;
  logic [CHECK_W-1:0] dec_check_in;
  logic [ DATA_W-1:0] dec_data_out;
  logic               dec_corrected;
  logic               dec_uncorrectable;

  crn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .secded_data_in  (enc_data),
      .secded_check_out(enc_check)
  );

  crn_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .secded_data_in      (dec_data_in),
      .secded_check_in     (dec_check_in),
      .secded_data_out     (dec_data_out),
      .secded_corrected    (dec_corrected),
      .secded_uncorrectable(dec_uncorrectable)
  );

  // Draw random data
  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value = (value << 32) | DATA_W'($urandom());
    return value;
  endfunction

  // Encode and present a corrupted codeword to the decoder
  task automatic apply(input logic [DATA_W-1:0] data, input logic [CODE_W-1:0] flips);
    logic [CODE_W-1:0] code;
    enc_data = data;
    #1;
    code = {enc_check, enc_data} ^ flips;
    {dec_check_in, dec_data_in} = code;
    #1;
  endtask

  task automatic run_zero(output int errors);
    errors = 0;
    apply('0, '0);
    if (enc_check != '0 || dec_corrected || dec_uncorrectable || dec_data_out != '0) errors++;
  endtask

  task automatic run_single(input int words, output int errors);
    logic [DATA_W-1:0] data;
    errors = 0;
    for (int w = 0; w < words; w++) begin
      data = (w == 0) ? '0 : (w == 1) ? '1 : random_data();
      apply(data, '0);
      if (dec_data_out != data || dec_corrected || dec_uncorrectable) errors++;
      for (int b = 0; b < CODE_W; b++) begin
        apply(data, CODE_W'(1) << b);
        if (dec_data_out != data || !dec_corrected || dec_uncorrectable) begin
          if (errors < 5)
            $display(
                "  width %0d data %h bit %0d: out %h c%b u%b",
                DATA_W,
                data,
                b,
                dec_data_out,
                dec_corrected,
                dec_uncorrectable
            );
          errors++;
        end
      end
    end
  endtask

  task automatic run_double(input int words, output int errors);
    logic [DATA_W-1:0] data;
    errors = 0;
    for (int w = 0; w < words; w++) begin
      data = (w == 0) ? '0 : (w == 1) ? '1 : random_data();
      for (int a = 0; a < CODE_W; a++) begin
        for (int b = a + 1; b < CODE_W; b++) begin
          apply(data, (CODE_W'(1) << a) | (CODE_W'(1) << b));
          if (dec_corrected || !dec_uncorrectable) begin
            if (errors < 5)
              $display(
                  "  width %0d data %h bits %0d,%0d: c%b u%b",
                  DATA_W,
                  data,
                  a,
                  b,
                  dec_corrected,
                  dec_uncorrectable
              );
            errors++;
          end
        end
      end
    end
  endtask

endmodule
