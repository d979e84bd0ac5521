// Random fields and error patterns for the header code round-trip checker.
module tb_hdr_code;
  import bnh_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WORD_W = 24;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic [ HDR_FIELD_W-1:0] in_fields;
  logic [CODE_BLOCK_W-1:0] error;
  int                      good_count;
  int                      reject_count;

  bnh_hdr_code_fv u_fv (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_fields(in_fields),
      .error    (error)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ERROR PATTERNS
  function automatic logic [CODE_BLOCK_W-1:0] make_error(int four_word);
    logic [CODE_BLOCK_W-1:0] pattern;
    int weight;
    int position;
    pattern = '0;
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      weight = (w == four_word) ? 4 : $urandom_range(0, 3);
      while (weight > 0) begin
        position = $urandom_range(0, WORD_W - 1);
        if (!pattern[GOLAY_WORDS*position+w]) begin
          pattern[GOLAY_WORDS*position+w] = 1'b1;
          weight--;
        end
      end
    end
    // Bytes 30 and 31 are outside the code
    pattern[CODE_BLOCK_W-1-:16] = 16'($urandom);
    return pattern;
  endfunction

  // STIMULUS
  initial begin
    rst_n        = 1'b0;
    in_valid     = 1'b0;
    in_fields    = '0;
    error        = '0;
    good_count   = 0;
    reject_count = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      in_valid  = ($urandom_range(0, 7) != 0);
      in_fields = HDR_FIELD_W'({$urandom, $urandom, $urandom, $urandom});
      case ($urandom_range(
          0, 3
      ))
        0: error = '0;
        1: error = make_error(int'($urandom_range(0, GOLAY_WORDS - 1)));
        2: error = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        default: error = make_error(-1);
      endcase
    end
    repeat (8) @(negedge clk);
    $display("tb_hdr_code: %0d good blocks checked, %0d four-error blocks checked", good_count,
             reject_count);
    if (good_count == 0 || reject_count == 0) begin
      $error("tb_hdr_code: a property was never exercised");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (u_fv.enc_valid && u_fv.error_le3) begin
      good_count <= good_count + 1;
    end
    if (u_fv.enc_valid && u_fv.error_four) begin
      reject_count <= reject_count + 1;
    end
  end

endmodule
