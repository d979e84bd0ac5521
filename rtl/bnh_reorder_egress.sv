// One class egress port: frames cut from the class byte stream, each aligned to byte 0.
module bnh_reorder_egress
  import bnh_pkg::*;
#(
    parameter int unsigned RAW_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Raw fragment beats from delivery
    input  logic              dlv_eg_valid,
    input  logic [BEAT_W-1:0] dlv_eg_data,
    input  logic              dlv_eg_marker,
    input  logic [       6:0] dlv_eg_nbytes,
    input  logic              dlv_eg_start_valid,
    input  logic [       5:0] dlv_eg_start_lane,
    output logic              eg_dlv_pop,

    // Class port
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [    BEAT_W-1:0] m_axis_tdata,
    output logic [BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                  m_axis_tlast,
    output logic                  m_axis_tuser,

    // Counter events
    output logic [6:0] eg_all_bytes,
    output logic       eg_all_bad,

    output logic eg_chk_raw_overflow
);

  localparam int unsigned RAW_W = $clog2(RAW_DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);

  typedef enum logic [1:0] {
    MD_SEEK  = 2'd0,
    MD_DELIM = 2'd1,
    MD_FRAME = 2'd2
  } mode_e;

  typedef enum logic [2:0] {
    SEG_APPEND = 3'd0,
    SEG_FULL   = 3'd1,
    SEG_LAST   = 3'd2,
    SEG_FINAL  = 3'd3,
    SEG_RUNT   = 3'd4
  } seg_e;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              marker;
    logic [6:0]        nbytes;
    logic              sv;
    logic [5:0]        slane;
  } raw_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [6:0]        nbytes;
    logic              last;
    logic              user;
    logic              pad;
  } out_t;

  // RAW FIFO
  raw_t                  raw_push;
  logic                  raw_room;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [      RAW_W:0] raw_cnt;  // room is held by the delivery credit
  /* verilator lint_on UNUSEDSIGNAL */
  raw_t                  head;
  logic                  head_valid;
  logic                  raw_pop;

  // CONTROL
  mode_e                 md;
  logic  [          5:0] pos;
  logic  [          1:0] dcnt;
  logic  [         23:0] dval;
  logic  [         15:0] rem;
  logic                  err;
  logic  [          5:0] accn;
  logic                  fopen;
  logic                  fin_pend;
  logic                  go;

  // SEGMENT STAGE
  logic                  seg_valid;
  seg_e                  seg_kind;
  logic  [   BEAT_W-1:0] seg_data;
  logic  [          5:0] seg_shift;
  logic  [          5:0] seg_accn;
  logic  [          6:0] seg_nbytes;
  logic                  seg_last;
  logic                  seg_user;
  logic                  seg_emit;

  // DATAPATH
  logic  [   BEAT_W-1:0] acc;
  logic  [   BEAT_W-1:0] rot;
  logic  [   BEAT_W-1:0] merged;
  logic                  dp_push;
  out_t                  dp_out;

  // OUTPUT FIFO
  out_t  [OUT_DEPTH-1:0] outq;
  logic  [    OUT_W-1:0] out_wr;
  logic  [    OUT_W-1:0] out_rd;
  logic  [      OUT_W:0] out_cnt;
  out_t                  out_head;
  logic                  out_pop;
  logic                  out_push;
  out_t                  out_push_data;
  logic                  runt_pend;
  logic                  port_mid;

  // RAW FIFO
  assign raw_push = '{
          data: dlv_eg_data,
          marker: dlv_eg_marker,
          nbytes: dlv_eg_nbytes,
          sv: dlv_eg_start_valid,
          slane: dlv_eg_start_lane
      };

  bnh_fifo #(
      .WIDTH($bits(raw_t)),
      .DEPTH(RAW_DEPTH)
  ) u_raw (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (flush),
      .push      (dlv_eg_valid),
      .push_data (raw_push),
      .push_ready(raw_room),
      .pop       (raw_pop),
      .pop_data  (head),
      .pop_valid (head_valid),
      .count     (raw_cnt)
  );

  assign eg_dlv_pop = raw_pop;
  assign eg_chk_raw_overflow = dlv_eg_valid && !raw_pop && !raw_room;

  // CONTROL
  // One segment a cycle: a delimiter piece, or the bytes of one frame in the
  // head beat. An emitting segment is issued only when the output FIFO has a
  // free entry beyond the one the datapath may be filling.
  logic [ 6:0] avail;
  logic [ 2:0] dneed;
  logic [ 2:0] dtake;
  logic [23:0] dnext;
  logic [ 6:0] ftake;
  logic [ 7:0] ftot;
  logic [15:0] rem_next;
  logic        head_done;

  assign go = !flush && ((out_cnt + (OUT_W + 1)'(seg_valid && seg_emit)) < (OUT_W + 1)'(OUT_DEPTH));
  assign avail = head.nbytes - 7'(pos);
  assign dneed = 3'd4 - 3'(dcnt);
  assign dtake = (7'(dneed) < avail) ? dneed : avail[2:0];

  always_comb begin
    dnext = dval;
    for (int i = 0; i < 3; i++) begin
      logic [5:0] lane;
      lane = pos + 6'(i) - 6'(dcnt);
      if ((3'(i) >= 3'(dcnt)) && (3'(i) < 3'(dcnt) + dtake)) begin
        dnext[8*i+:8] = head.data[8*lane+:8];
      end
    end
  end

  assign ftake = ({9'd0, avail} < rem) ? avail : rem[6:0];
  assign ftot = 8'(accn) + 8'(ftake);
  assign rem_next = rem - 16'(ftake);

  always_comb begin
    head_done = 1'b0;
    raw_pop   = 1'b0;
    if (go && !fin_pend && head_valid) begin
      if (head.marker) begin
        raw_pop = 1'b1;
      end else begin
        case (md)
          MD_SEEK:  raw_pop = !head.sv;
          MD_DELIM: head_done = (7'(dneed) >= avail);
          default:  head_done = ({9'd0, avail} <= rem);
        endcase
        if (md != MD_SEEK) begin
          raw_pop = head_done;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md        <= MD_SEEK;
      pos       <= '0;
      dcnt      <= '0;
      accn      <= '0;
      fopen     <= 1'b0;
      fin_pend  <= 1'b0;
      seg_valid <= 1'b0;
      seg_emit  <= 1'b0;
    end else if (flush) begin
      md        <= MD_SEEK;
      pos       <= '0;
      dcnt      <= '0;
      accn      <= '0;
      fopen     <= 1'b0;
      fin_pend  <= 1'b0;
      seg_valid <= 1'b0;
      seg_emit  <= 1'b0;
    end else begin
      seg_valid <= 1'b0;
      seg_emit  <= 1'b0;
      if (go && fin_pend) begin
        seg_valid <= 1'b1;
        seg_emit  <= 1'b1;
        fin_pend  <= 1'b0;
        accn      <= '0;
      end else if (go && head_valid) begin
        if (head.marker) begin
          // A break ends an open frame with the bytes still pending, or with
          // one zero byte when a beat boundary has just been passed.
          if (fopen) begin
            seg_valid <= 1'b1;
            seg_emit  <= 1'b1;
          end
          md    <= MD_SEEK;
          pos   <= '0;
          dcnt  <= '0;
          accn  <= '0;
          fopen <= 1'b0;
        end else begin
          case (md)
            MD_SEEK: begin
              if (head.sv) begin
                md   <= MD_DELIM;
                pos  <= head.slane;
                dcnt <= '0;
              end
            end
            MD_DELIM: begin
              if (3'(dcnt) + dtake == 3'd4) begin
                dcnt <= '0;
                if (dnext[15:0] != '0) begin
                  md <= MD_FRAME;
                end
              end else begin
                dcnt <= dcnt + dtake[1:0];
              end
              pos <= head_done ? '0 : pos + 6'(dtake);
            end
            default: begin
              seg_valid <= 1'b1;
              fopen     <= 1'b1;
              pos       <= head_done ? '0 : pos + 6'(ftake);
              if (ftot >= 8'd64) begin
                seg_emit <= 1'b1;
                accn     <= 6'(ftot - 8'd64);
                if (rem_next == '0) begin
                  md       <= MD_DELIM;
                  fopen    <= 1'b0;
                  fin_pend <= (ftot != 8'd64);
                end
              end else if (rem_next == '0) begin
                seg_emit <= 1'b1;
                accn     <= '0;
                md       <= MD_DELIM;
                fopen    <= 1'b0;
              end else begin
                accn <= ftot[5:0];
              end
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go && !fin_pend && head_valid && !head.marker && (md == MD_DELIM)) begin
      dval <= dnext;
      if (3'(dcnt) + dtake == 3'd4) begin
        rem <= dnext[15:0];
        err <= dnext[16];
      end
    end else if (go && !fin_pend && head_valid && !head.marker && (md == MD_FRAME)) begin
      rem <= rem_next;
    end
  end

  // Segment description for the datapath
  always_ff @(posedge clk) begin
    seg_data  <= head.data;
    seg_shift <= pos - accn;
    seg_accn  <= accn;
    seg_user  <= err;
    if (fin_pend) begin
      seg_kind   <= SEG_FINAL;
      seg_nbytes <= 7'(accn);
      seg_last   <= 1'b1;
    end else if (head.marker) begin
      seg_kind   <= SEG_RUNT;
      seg_nbytes <= (accn == '0) ? 7'd1 : 7'(accn);
      seg_last   <= 1'b1;
      seg_user   <= 1'b1;
    end else if (ftot >= 8'd64) begin
      seg_kind   <= SEG_FULL;
      seg_nbytes <= 7'd64;
      seg_last   <= (rem_next == '0) && (ftot == 8'd64);
    end else if (rem_next == '0) begin
      seg_kind   <= SEG_LAST;
      seg_nbytes <= 7'(ftot);
      seg_last   <= 1'b1;
    end else begin
      seg_kind   <= SEG_APPEND;
      seg_nbytes <= 7'(ftot);
      seg_last   <= 1'b0;
    end
  end

  // DATAPATH
  // Lane j of the rotated beat holds input byte j + shift, so the segment's
  // first byte lands just after the bytes already accumulated, and bytes past
  // a full beat wrap to lane 0 as the next accumulator.
  always_comb begin
    for (int j = 0; j < BEAT_BYTES; j++) begin
      logic [5:0] src;
      src = 6'(j) + seg_shift;
      rot[8*j+:8] = seg_data[8*src+:8];
      merged[8*j+:8] = (6'(j) < seg_accn) ? acc[8*j+:8] : rot[8*j+:8];
    end
  end

  always_comb begin
    logic [BEAT_W-1:0] raw_out;
    case (seg_kind)
      SEG_FINAL: raw_out = acc;
      SEG_RUNT:  raw_out = (seg_accn == '0) ? '0 : acc;
      default:   raw_out = merged;
    endcase
    for (int j = 0; j < BEAT_BYTES; j++) begin
      dp_out.data[8*j+:8] = (7'(j) < seg_nbytes) ? raw_out[8*j+:8] : 8'd0;
    end
    dp_out.pad    = (seg_kind == SEG_RUNT) && (seg_accn == '0);
    dp_out.nbytes = dp_out.pad ? '0 : seg_nbytes;
    dp_out.last   = seg_last;
    dp_out.user   = seg_user && seg_last;
  end

  assign dp_push = seg_valid && seg_emit && !flush;

  always_ff @(posedge clk) begin
    if (seg_valid) begin
      case (seg_kind)
        SEG_APPEND: acc <= merged;
        SEG_FULL:   acc <= rot;
        default:    acc <= acc;
      endcase
    end
  end

  // OUTPUT FIFO AND PORT
  // At a flush the beat on the port stays until taken, as AXI requires, and
  // a frame left open there ends with a null beat (tkeep all low) carrying
  // tlast and tuser.
  assign out_head = outq[out_rd];
  assign out_pop  = m_axis_tvalid && m_axis_tready;
  assign out_push = dp_push || runt_pend;

  always_comb begin
    if (runt_pend) begin
      out_push_data        = '0;
      out_push_data.nbytes = 7'd0;
      out_push_data.last   = 1'b1;
      out_push_data.user   = 1'b1;
      out_push_data.pad    = 1'b1;
    end else begin
      out_push_data = dp_out;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr    <= '0;
      out_rd    <= '0;
      out_cnt   <= '0;
      runt_pend <= 1'b0;
      port_mid  <= 1'b0;
    end else begin
      if (out_pop) begin
        port_mid <= !out_head.last;
      end
      if (flush) begin
        if ((out_cnt != '0) && !out_pop) begin
          out_wr    <= out_rd + OUT_W'(1);
          out_cnt   <= (OUT_W + 1)'(1);
          runt_pend <= !out_head.last;
        end else begin
          out_wr    <= out_rd + OUT_W'(out_pop);
          out_rd    <= out_rd + OUT_W'(out_pop);
          out_cnt   <= '0;
          runt_pend <= out_pop ? !out_head.last : port_mid;
        end
      end else begin
        runt_pend <= 1'b0;
        if (out_push) begin
          out_wr <= out_wr + OUT_W'(1);
        end
        if (out_pop) begin
          out_rd <= out_rd + OUT_W'(1);
        end
        out_cnt <= out_cnt + (OUT_W + 1)'(out_push) - (OUT_W + 1)'(out_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_push && !flush) begin
      outq[out_wr] <= out_push_data;
    end
  end

  assign m_axis_tvalid = (out_cnt != '0);
  assign m_axis_tdata  = out_head.data;
  assign m_axis_tlast  = out_head.last;
  assign m_axis_tuser  = out_head.user;

  always_comb begin
    for (int j = 0; j < BEAT_BYTES; j++) begin
      m_axis_tkeep[j] = (7'(j) < out_head.nbytes);
    end
  end

  // COUNTER EVENTS
  assign eg_all_bytes = (out_pop && !out_head.pad) ? out_head.nbytes : '0;
  assign eg_all_bad   = out_pop && out_head.last && out_head.user;

endmodule
