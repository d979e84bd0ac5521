// Peer ACK section: capture, CRC and form check, expansion into the peer bitmap.
module bnh_ack_parse
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW      = 8192,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,

    // Burst context, and the header of the region now arriving
    input logic                     linked,
    input logic       [EPOCH_W-1:0] epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_hdr_t               region_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decoded region
    input logic                  in_valid,
    input logic [    BEAT_W-1:0] in_data,
    input logic [BEAT_BYTES-1:0] in_fail,
    input logic                  in_first,
    input logic                  in_last,

    // Section result
    output logic                                             peer_done,
    output logic                                             peer_ok,
    output burst_type_e                                      peer_type,
    output logic        [        EPOCH_W-1:0]                peer_epoch,
    output logic        [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] peer_freed,
    output logic        [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] peer_caps,
    output logic                                             peer_valid,
    output peer_ack_t                                        peer,

    // Peer bitmap read port
    input  logic        pbm_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 6:0] pbm_rd_addr,  // upper bits zero in smaller builds
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [63:0] pbm_rd_data,
    input  logic        scan_busy
);

  localparam int unsigned SEC_AW = 5;
  localparam int unsigned SEC_MAX = ACK_HEAD_BYTES + WINDOW / 8 + CRC32_BYTES;
  localparam int unsigned HEAD_W = ACK_HEAD_BYTES * 8;

  // CAPTURE
  logic              cap_active;
  logic              cap_bank;  // section store bank of the region now arriving
  logic [      15:0] cap_len;
  logic              cap_len_ok;
  logic [SEC_AW-1:0] cap_beat;
  logic [SEC_AW-1:0] cap_last_beat;
  logic [SEC_AW-1:0] cap_crc_beat;
  logic [SEC_AW-1:0] cap_trailer_beat;
  logic              cap_start;
  logic              cap_take;
  logic              cap_cut;
  logic [SEC_AW-1:0] take_beat;
  logic [      15:0] start_len;
  logic              cap_len_ok_now;
  logic [SEC_AW-1:0] last_beat_now;
  logic [      15:0] len_now;

  assign start_len = region_hdr.ack_len;
  assign cap_start = in_valid && in_first;
  assign take_beat = in_first ? '0 : cap_beat;
  assign cap_take = in_valid && (cap_start || cap_active) && cap_len_ok_now &&
                    (take_beat <= last_beat_now);
  assign cap_cut = in_valid && in_last && (take_beat < last_beat_now);

  assign len_now = in_first ? start_len : cap_len;
  assign cap_len_ok_now = in_first ?
      ((start_len >= 16'(ACK_HEAD_BYTES + CRC32_BYTES)) && (start_len[1:0] == 2'b00) &&
       (start_len <= 16'(SEC_MAX))) : cap_len_ok;
  assign last_beat_now = SEC_AW'((len_now - 16'd1) >> 6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_active       <= 1'b0;
      cap_bank         <= 1'b0;
      cap_len          <= '0;
      cap_len_ok       <= 1'b0;
      cap_beat         <= '0;
      cap_last_beat    <= '0;
      cap_crc_beat     <= '0;
      cap_trailer_beat <= '0;
    end else begin
      if (cap_start) begin
        cap_active       <= cap_len_ok_now && !in_last && (last_beat_now != '0);
        cap_bank         <= !cap_bank;
        cap_len          <= start_len;
        cap_len_ok       <= cap_len_ok_now;
        cap_last_beat    <= last_beat_now;
        cap_crc_beat     <= SEC_AW'((start_len - 16'd5) >> 6);
        cap_trailer_beat <= SEC_AW'((start_len - 16'd4) >> 6);
      end else if (cap_active && in_valid && ((cap_beat == cap_last_beat) || in_last)) begin
        cap_active <= 1'b0;
      end
      if (in_valid) begin
        cap_beat <= take_beat + SEC_AW'(1);
      end
    end
  end

  // BURST OF THE SECTION
  // Type and epoch are taken with the region's first beat, because the check
  // comes after the region has left the header queue. They then travel with
  // the section's beats, so the next region cannot overwrite them before the
  // result is out.
  burst_type_e               sec_type_q;
  logic        [EPOCH_W-1:0] sec_epoch_q;
  burst_type_e               sec_type_now;
  logic        [EPOCH_W-1:0] sec_epoch_now;

  assign sec_type_now  = in_first ? region_hdr.btype : sec_type_q;
  assign sec_epoch_now = in_first ? region_hdr.epoch : sec_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_type_q  <= BURST_DATA;
      sec_epoch_q <= '0;
    end else if (cap_start) begin
      sec_type_q  <= region_hdr.btype;
      sec_epoch_q <= region_hdr.epoch;
    end
  end

  // Stage the beat before the CRC
  logic                         st_valid;
  logic                         st_first;
  logic                         st_end;  // last section beat or cut off
  logic                         st_cut;
  logic        [    SEC_AW-1:0] st_beat;
  logic                         st_bank;
  logic        [    BEAT_W-1:0] st_data;
  logic        [BEAT_BYTES-1:0] st_fail;
  logic                         st_bad_len;
  burst_type_e                  st_type;
  logic        [   EPOCH_W-1:0] st_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid   <= 1'b0;
      st_end     <= 1'b0;
      st_cut     <= 1'b0;
      st_bad_len <= 1'b0;
      st_type    <= BURST_DATA;
      st_epoch   <= '0;
    end else begin
      st_valid   <= cap_take;
      st_end     <= cap_take && ((take_beat == last_beat_now) || cap_cut);
      st_cut     <= cap_take && cap_cut;
      st_bad_len <= cap_start && !cap_len_ok_now;
      if (cap_take || cap_start) begin
        st_type  <= sec_type_now;
        st_epoch <= sec_epoch_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cap_take) begin
      st_first <= take_beat == '0;
      st_beat  <= take_beat;
      st_bank  <= in_first ? !cap_bank : cap_bank;
      st_data  <= in_data;
      st_fail  <= in_fail;
    end
  end

  // SECTION BUFFER
  logic              buf_rd_en;
  logic [  SEC_AW:0] buf_rd_addr;
  logic [BEAT_W-1:0] buf_rd_data;

  bnh_ram_1r1w #(
      .DEPTH(2 << SEC_AW),
      .WIDTH(BEAT_W)
  ) u_section (
      .clk    (clk),
      .wr_en  (st_valid),
      .wr_addr({st_bank, st_beat}),
      .wr_data(st_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // CRC, FAILED BYTES AND TRAILER
  logic                  crc_in_valid;
  logic [           6:0] crc_in_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  crc_out_valid;  // the check waits for the last section beat instead
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          31:0] crc_out;
  logic [          15:0] beat_start;
  logic [           6:0] crc_bytes_left;
  logic [          15:0] sec_bytes_left;
  logic [BEAT_BYTES-1:0] sec_mask;
  logic                  any_fail;
  logic [          31:0] trailer;
  logic [    HEAD_W-1:0] head;

  assign beat_start = {5'b0, st_beat, 6'b000000};
  assign crc_bytes_left = 7'(cap_len - 16'(CRC32_BYTES) - beat_start);
  assign sec_bytes_left = cap_len - beat_start;
  assign crc_in_valid = st_valid && (st_beat <= cap_crc_beat);
  assign crc_in_bytes = (st_beat == cap_crc_beat) ? crc_bytes_left : 7'd64;
  assign sec_mask = (sec_bytes_left >= 16'd64) ? '1 :
                    ((BEAT_BYTES'(1) << sec_bytes_left[5:0]) - BEAT_BYTES'(1));

  bnh_crc32 u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .in_first (st_first),
      .in_last  (st_beat == cap_crc_beat),
      .in_data  (st_data),
      .in_bytes (crc_in_bytes),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_fail <= 1'b0;
      trailer  <= '0;
      head     <= '0;
    end else if (st_valid) begin
      any_fail <= (!st_first && any_fail) || |(st_fail & sec_mask);
      if (st_beat == cap_trailer_beat) begin
        trailer <= 32'(st_data >> {cap_len[5:2] - 4'd1, 5'b00000});
      end
      if (st_first) begin
        head <= st_data[HEAD_W-1:0];
      end
    end
  end

  // CHECK
  logic                      fin_valid;
  logic                      fin_cut;
  logic                      fin_bad_len;
  logic                      fin_bank;
  logic        [       15:0] fin_len;
  burst_type_e               fin_type;
  logic        [EPOCH_W-1:0] fin_epoch;
  logic        [  SEQ_W-1:0] head_base;
  logic        [  SEQ_W-1:0] head_end;
  logic        [        7:0] head_form;
  logic        [        7:0] head_zero;
  logic        [       15:0] head_body;
  logic        [  SEQ_W-1:0] head_span;
  logic                      form_ok;
  logic                      section_ok;
  logic                      want_update;

  assign head_base = head[15:0];
  assign head_end  = head[31:16];
  assign head_form = head[39:32];
  assign head_zero = head[47:40];
  assign head_body = head[63:48];
  assign head_span = head_end - head_base;

  always_comb begin
    case (head_form)
      ACK_ALL: form_ok = (head_body == '0) && (head_span == '0);
      ACK_BITMAP:
      form_ok = (head_span != '0) && (head_span <= SEQ_W'(WINDOW)) &&
                            (head_body == (((head_span + 16'd31) >> 5) << 2));
      ACK_RANGES: form_ok = (head_span != '0) && (head_span <= SEQ_W'(WINDOW)) && (head_body != '0);
      default: form_ok = 1'b0;
    endcase
  end

  assign section_ok = !fin_cut && !any_fail && (crc_out == trailer) && (head_zero == '0) &&
                      (head_body == fin_len - 16'(ACK_HEAD_BYTES + CRC32_BYTES)) && form_ok;
  assign want_update = section_ok && linked && (fin_epoch == epoch) &&
                       ((fin_type == BURST_DATA) || (fin_type == BURST_ACK_REQ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid   <= 1'b0;
      fin_cut     <= 1'b0;
      fin_bad_len <= 1'b0;
      fin_bank    <= 1'b0;
      fin_len     <= '0;
      fin_type    <= BURST_DATA;
      fin_epoch   <= '0;
    end else begin
      fin_valid   <= st_valid && st_end;
      fin_cut     <= st_cut;
      fin_bad_len <= st_bad_len;
      if (st_valid && st_end) begin
        fin_bank <= st_bank;
        fin_len  <= cap_len;
      end
      if ((st_valid && st_end) || st_bad_len) begin
        fin_type  <= st_type;
        fin_epoch <= st_epoch;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_done  <= 1'b0;
      peer_ok    <= 1'b0;
      peer_type  <= BURST_DATA;
      peer_epoch <= '0;
      peer_freed <= '0;
      peer_caps  <= '0;
    end else begin
      peer_done <= fin_valid || fin_bad_len;
      if (fin_valid || fin_bad_len) begin
        peer_ok    <= fin_valid && section_ok;
        peer_type  <= fin_type;
        peer_epoch <= fin_epoch;
        for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
          peer_freed[c] <= (c < NUM_CLASSES) ? head[64+32*c+:CREDIT_W] : '0;
          peer_caps[c]  <= (c < NUM_CLASSES) ? head[192+32*c+:BLK_CNT_W] : '0;
        end
      end
    end
  end

  // EXPANSION
  peer_sec_t sec;

  assign sec = '{
          body: head_body,
          form: ack_form_e'(head_form),
          end_seq: head_end,
          base: head_base,
          bank: fin_bank
      };

  bnh_ack_expand #(
      .WINDOW(WINDOW),
      .SEC_AW(SEC_AW)
  ) u_expand (
      .clk           (clk),
      .rst_n         (rst_n),
      .sec_valid     (fin_valid && want_update),
      .sec           (sec),
      .recapture     (cap_start),
      .recapture_bank(!cap_bank),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_addr   (buf_rd_addr),
      .buf_rd_data   (buf_rd_data),
      .peer_valid    (peer_valid),
      .peer          (peer),
      .pbm_rd_en     (pbm_rd_en),
      .pbm_rd_addr   (pbm_rd_addr),
      .pbm_rd_data   (pbm_rd_data),
      .scan_busy     (scan_busy)
  );

endmodule
