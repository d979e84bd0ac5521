// Shared widths, formats and unit-to-unit transactions of Bonham-DLL.
package bnh_pkg;

  /* verilator lint_off UNUSEDPARAM */
  // Some constants are read only by the bound checkers and software

  // BEATS AND STORE BLOCKS
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEAT_W = BEAT_BYTES * 8;
  localparam int unsigned BEAT_W_LOG = $clog2(BEAT_BYTES);  // byte offset bits within a beat
  localparam int unsigned BLOCK_BYTES = 256;
  localparam int unsigned BEATS_PER_BLOCK = BLOCK_BYTES / BEAT_BYTES;

  // Widths sized for the largest build (BUF_BYTES = 2 MiB). Smaller builds
  // carry the upper bits as zero.
  localparam int unsigned BUF_BYTES_MAX = 2 * 1024 * 1024;
  localparam int unsigned BLOCKS_MAX = BUF_BYTES_MAX / BLOCK_BYTES;
  localparam int unsigned BLK_W = $clog2(BLOCKS_MAX);  // store block index
  localparam int unsigned BEAT_ADDR_W = BLK_W + $clog2(BEATS_PER_BLOCK);
  localparam int unsigned BLK_CNT_W = BLK_W + 1;  // 0 to BLOCKS_MAX

  localparam int unsigned NUM_CLASSES_MAX = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned BURST_NUM_W = 16;
  localparam int unsigned CREDIT_W = 20;  // reserved and freed block counters

  // Fragment payload length 1 to 4096 bytes, carried as length minus one
  localparam int unsigned FRAG_BYTES_MAX = 4096;
  localparam int unsigned LEN_W = 12;
  localparam int unsigned FRAG_BLKS_MAX = FRAG_BYTES_MAX / BLOCK_BYTES;
  localparam int unsigned FRAG_BLKS_W = $clog2(FRAG_BLKS_MAX) + 1;  // 1 to 16
  localparam int unsigned FRAG_UNITS_W = 4;  // fragment length in 256 B units, minus one

  // Region layout
  localparam int unsigned CODE_BLOCK_BYTES = 32;  // one header code block
  localparam int unsigned SLOT_MIN_BYTES = 288;  // minimum fragment slot in the region
  localparam int unsigned CRC32_BYTES = 4;
  localparam int unsigned DELIM_BYTES = 4;
  localparam int unsigned FRAME_LEN_W = 16;

  localparam int unsigned BYTE_CNT_W = 22;  // region byte counts up to 2 MiB
  localparam int unsigned TIME_US_W = 16;  // microsecond time stamps, modulo 2^16
  localparam int unsigned CYCLE_W = 32;  // timers in clk cycles

  // HEADER CODE
  localparam int unsigned HDR_INFO_W = 120;  // ten Golay (24,12) messages
  localparam int unsigned HDR_FIELD_W = 104;  // fields protected by the CRC-16
  localparam int unsigned HDR_CRC_W = 16;
  localparam int unsigned GOLAY_WORDS = 10;
  localparam int unsigned CODE_BLOCK_W = CODE_BLOCK_BYTES * 8;
  localparam int unsigned HDR_ENC_LAT = 1;  // bnh_hdr_enc cycles, fields to code block
  localparam int unsigned HDR_DEC_LAT = 3;  // bnh_hdr_dec cycles, code block to fields

  // FEC MODES
  typedef enum logic [1:0] {
    MODE_OFF   = 2'd0,
    MODE_RS249 = 2'd1,
    MODE_RS239 = 2'd2,
    MODE_RS223 = 2'd3
  } fec_mode_e;

  localparam int unsigned NUM_MODES = 4;
  localparam int unsigned RS_N = 255;
  localparam int unsigned RS_T_MAX = 16;

  // Correction capability of a mode
  function automatic logic [4:0] mode_t(fec_mode_e mode);
    case (mode)
      MODE_RS249: return 5'd3;
      MODE_RS239: return 5'd8;
      MODE_RS223: return 5'd16;
      default: return 5'd0;
    endcase
  endfunction

  // Data symbols per lane codeword; 255 stands for FEC off
  function automatic logic [7:0] mode_k(fec_mode_e mode);
    case (mode)
      MODE_RS249: return 8'd249;
      MODE_RS239: return 8'd239;
      MODE_RS223: return 8'd223;
      default: return 8'd255;
    endcase
  endfunction

  // HARQ SIZES
  // Kept codewords per burst are BUF_BYTES / 4 KiB and held fragments twice that; the widths
  // below fit the 2 MiB build
  localparam int unsigned HARQ_KEEP_BYTES = 4096;  // store bytes per kept codeword
  localparam int unsigned HARQ_KEEP_MAX = BUF_BYTES_MAX / HARQ_KEEP_BYTES;
  localparam int unsigned HARQ_HELD_MAX = 2 * HARQ_KEEP_MAX;
  localparam int unsigned KEEP_IDX_W = $clog2(HARQ_KEEP_MAX);
  localparam int unsigned KEEP_CNT_W = KEEP_IDX_W + 1;
  localparam int unsigned HELD_IDX_W = $clog2(HARQ_HELD_MAX);
  localparam int unsigned IR_CNT_W = 12;  // IR entries named by a burst header
  localparam int unsigned IR_VALUES = 16;  // redundancy values per codeword
  localparam int unsigned HARQ_SYN_MAX = 48;  // syndromes after combining at t = 16
  localparam int unsigned SUSPECT_T = 3;  // corrections that make an RS(255,249) word suspect
  localparam int unsigned IRS_BLK_W = 12;  // IRS block index within a burst
  localparam int unsigned LANE_IDX_W = 4;  // lane of an IRS block, depth 16
  localparam int unsigned IRS_DEPTH_MAX = 16;
  localparam int unsigned BLK_CW_CNT_W = $clog2(IRS_DEPTH_MAX) + 1;  // codewords of one block
  localparam int unsigned REQ_HEAD_BYTES = 8;  // burst_num, block entries, range entries, zero
  localparam int unsigned REQ_ENTRY_BYTES = 4;  // one kept block or one held range
  // The longest request section is the largest slot, so it fits beside the largest ACK section
  localparam int unsigned REQ_LEN_MAX = CODE_BLOCK_BYTES + FRAG_BYTES_MAX + CRC32_BYTES;
  localparam int unsigned IR_ENTRY_BYTES = 2 * CODE_BLOCK_BYTES;
  localparam int unsigned IR_HALF_VALUES = IR_VALUES / 2;

  // BURST HEADER
  typedef enum logic [1:0] {
    BURST_DATA      = 2'd0,
    BURST_ACK_REQ   = 2'd1,
    BURST_SETUP     = 2'd2,
    BURST_SETUP_ACK = 2'd3
  } burst_type_e;

  // Field order from least significant bit upward; spare bits are sent as zero
  typedef struct packed {
    logic [24:0]             spare;
    logic                    harq;       // SETUP and SETUP_ACK: HARQ offered
    logic [IR_CNT_W-1:0]     ir_count;   // IR entries after the request section
    logic [15:0]             req_len;    // request section bytes, multiple of four
    logic [15:0]             ack_len;    // ACK section bytes, multiple of four
    logic [FRAG_UNITS_W-1:0] req_frag;   // fragment length the peer must use, 256 B units minus one
    fec_mode_e               req_mode;   // mode the peer must use next
    fec_mode_e               mode;       // mode of this burst's coded region
    logic [BURST_NUM_W-1:0]  burst_num;
    logic [EPOCH_W-1:0]      epoch;
    burst_type_e             btype;
  } burst_hdr_t;

  // FRAGMENT HEADER
  typedef enum logic [1:0] {
    FRAG_DATA = 2'd0,
    FRAG_SKIP = 2'd1,
    FRAG_END  = 2'd2,
    FRAG_RSVD = 2'd3
  } frag_type_e;

  typedef struct packed {
    logic [41:0]        spare;
    logic [LEN_W-1:0]   ffo;        // offset of the first frame starting in the payload
    logic               ffo_valid;  // a frame starts in the payload
    logic [LEN_W-1:0]   len_m1;     // payload length minus one
    logic [SEQ_W-1:0]   class_seq;
    logic [SEQ_W-1:0]   seq;
    logic [CLASS_W-1:0] cls;
    logic               brk;        // class stream broken before this fragment
    frag_type_e         ftype;
  } frag_hdr_t;

  // ACK SECTION
  typedef enum logic [7:0] {
    ACK_ALL    = 8'd0,
    ACK_BITMAP = 8'd1,
    ACK_RANGES = 8'd2
  } ack_form_e;

  localparam int unsigned ACK_HEAD_BYTES = 40;  // base, end, form, body length, freed counts, capacities
  localparam int unsigned ACK_RANGE_BYTES = 4;
  localparam int unsigned ACK_SEC_BEATS_MAX = 18;  // head, 1024 B bitmap and CRC for WINDOW = 8192

  // ADAPTATION AND ACK PARSER WIDTHS
  localparam int unsigned ACK_LEN_W = 16;  // ACK section and body lengths in bytes
  localparam int unsigned ACK_COUNT_W = 32;  // per-class freed count and capacity of the ACK head
  localparam int unsigned CRC32_W = CRC32_BYTES * 8;
  localparam int unsigned PBM_WORD_W = 64;  // seqs in one peer bitmap word
  localparam int unsigned PBM_AW = $clog2(BLOCKS_MAX / PBM_WORD_W);
  localparam int unsigned SLOT_BYTES_W = 13;  // region bytes of one fragment slot
  localparam int unsigned FEC_MODE_W = $bits(fec_mode_e);
  localparam int unsigned BLK_CORR_W = 9;  // corrected symbols of one IRS block
  localparam int unsigned BLK_CW_W = 5;  // codewords of one IRS block
  localparam int unsigned HDR_BITS_W = 6;  // bits corrected in the burst header copy used
  localparam int unsigned FRAG_CNT_W = 16;  // fragments checked in one burst
  localparam int unsigned LA_THRESHOLD_W = 16;  // enter_above, leave_below and la_fail_limit

  // Class stream delimiter, little-endian in the stream
  typedef struct packed {
    logic [14:0]            spare;
    logic                   err;    // frame marked bad or over the maximum length
    logic [FRAME_LEN_W-1:0] len;    // frame bytes
  } delim_t;

  // REQUEST AND IR SECTIONS
  // Request section head, little-endian, followed by block entries, range entries and a CRC-32
  typedef struct packed {
    logic [15:0]            zero;
    logic [15:0]            ranges;     // held seq ranges
    logic [15:0]            blocks;     // kept block entries
    logic [BURST_NUM_W-1:0] burst_num;  // burst whose codewords were kept
  } req_head_t;

  // Kept block entry: lanes of one IRS block whose codewords are asked for
  typedef struct packed {
    logic [IRS_DEPTH_MAX-1:0] lanes;
    logic [3:0]               zero;
    logic [IRS_BLK_W-1:0]     block;
  } req_block_t;

  // Held range entry: count seqs from first
  typedef struct packed {
    logic [15:0]      count;
    logic [SEQ_W-1:0] first;
  } req_range_t;

  // Fields of one IR code block; an entry is two of them, half 0 then half 1
  typedef struct packed {
    logic [4:0]                     spare;
    logic [IR_HALF_VALUES-1:0][7:0] values;     // value 8 * half + i in element i
    fec_mode_e                      mode;       // mode of the burst the values belong to
    logic [LANE_IDX_W-1:0]          lane;
    logic [IRS_BLK_W-1:0]           block;
    logic [BURST_NUM_W-1:0]         burst_num;  // burst whose codeword is answered
    logic                           half;
  } ir_field_t;

  // LINK STATE
  typedef enum logic [1:0] {
    LINK_DOWN  = 2'd0,
    LINK_SETUP = 2'd1,
    LINK_UP    = 2'd2
  } link_state_e;

  // TRANSMIT SIDE TRANSACTIONS

  // Fragment completed by bnh_ingress, written to the descriptor table at its
  // first block (the fragment handle)
  typedef struct packed {
    logic [CLASS_W-1:0]     cls;
    logic [LEN_W-1:0]       len_m1;
    logic [FRAG_BLKS_W-1:0] nblk;
    logic [BLK_W-1:0]       first_blk;
    logic [BLK_W-1:0]       last_blk;
    logic                   ffo_valid;
    logic [LEN_W-1:0]       ffo;
    logic [TIME_US_W-1:0]   created_us;
  } frag_desc_t;

  // New fragment offered by the bnh_ingress scheduler to the planner
  typedef struct packed {
    logic [BLK_W-1:0]       handle;
    logic [CLASS_W-1:0]     cls;
    logic [LEN_W-1:0]       len_m1;
    logic [FRAG_BLKS_W-1:0] nblk;
    logic                   ffo_valid;
    logic [LEN_W-1:0]       ffo;
    logic                   brk;
  } new_frag_t;

  // Sequence numbers bound by the planner when it takes a new fragment
  typedef struct packed {
    logic [BLK_W-1:0] handle;
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] class_seq;
    logic             brk;
  } bind_t;

  // Retransmission candidate from bnh_txbuf; expired candidates go out as SKIP
  typedef struct packed {
    logic [BLK_W-1:0]       handle;
    logic [SEQ_W-1:0]       seq;
    logic [SEQ_W-1:0]       class_seq;
    logic [CLASS_W-1:0]     cls;
    logic [LEN_W-1:0]       len_m1;
    logic [FRAG_BLKS_W-1:0] nblk;
    logic                   ffo_valid;
    logic [LEN_W-1:0]       ffo;
    logic                   brk;
    logic                   expired;
  } rtx_frag_t;

  // Payload fetch from the transmit store
  typedef struct packed {
    logic [BLK_W-1:0] handle;  // first block of the chain
    logic [LEN_W-1:0] len_m1;
  } fetch_t;

  // Peer ACK, expanded: every seq in [base, next_seq) whose bit is clear in
  // the peer bitmap is missing, including seqs at or beyond end
  typedef struct packed {
    logic [SEQ_W-1:0] base;
    logic [SEQ_W-1:0] end_seq;
  } peer_ack_t;

  // Peer ACK section judged whole, waiting for its expansion
  typedef struct packed {
    logic [15:0]      body;     // body bytes
    ack_form_e        form;
    logic [SEQ_W-1:0] end_seq;
    logic [SEQ_W-1:0] base;
    logic             bank;     // section store bank
  } peer_sec_t;

  // RECEIVE SIDE TRANSACTIONS

  // Fragment accepted for the reorder store, after the duplicate check
  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [SEQ_W-1:0]   class_seq;
    logic [LEN_W-1:0]   len_m1;
    logic               ffo_valid;
    logic [LEN_W-1:0]   ffo;
    logic               brk;
  } rx_frag_t;

  // SKIP passed to the reorder store
  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [SEQ_W-1:0]   class_seq;
    logic [LEN_W-1:0]   len_m1;
  } rx_skip_t;

  // Per-block decoder statistics
  typedef struct packed {
    logic [4:0] codewords;  // codewords in the block
    logic [8:0] corrected;  // corrected symbols, all lanes
    logic [4:0] failed;     // failed codewords
  } dec_stat_t;

  // Per-burst receive statistics for adaptation
  typedef struct packed {
    logic        hdr_ok;
    fec_mode_e   mode;
    logic [15:0] codewords;
    logic [19:0] corrected;
    logic [15:0] failed;
    logic [15:0] frags;
    logic [15:0] frags_failed;
    logic        ack_failed;
    logic [11:0] hdr_bits_corrected;
    logic [11:0] hdr_blocks;
  } burst_stat_t;

  // HARQ TRANSACTIONS

  // Redundancy values of one outgoing codeword, from the encoder to the redundancy store
  typedef struct packed {
    logic                      first;   // first codeword of a burst: switch banks
    fec_mode_e                 mode;
    logic [IRS_BLK_W-1:0]      block;
    logic [LANE_IDX_W-1:0]     lane;
    logic [IR_VALUES-1:0][7:0] values;  // c(alpha^(2t+j)) in element j
  } ir_values_t;

  // Failed or suspect codeword offered by the decoder to the kept store
  typedef struct packed {
    logic [HARQ_SYN_MAX-1:0][7:0] syn;      // S_0 to S_(2t+15) of the word as received, rest zero
    logic [SUSPECT_T-1:0][7:0]    fix_pos;  // suspect: slots corrected at first reception
    logic [SUSPECT_T-1:0][7:0]    fix_val;  // suspect: error values applied there
    logic                         suspect;
    fec_mode_e                    mode;
    logic [IRS_BLK_W-1:0]         block;
    logic [LANE_IDX_W-1:0]        lane;
  } keep_cw_t;

  // Fragment held by the receive check, for the held queue
  typedef struct packed {
    logic [CLASS_W-1:0]    cls;
    logic [SEQ_W-1:0]      seq;
    logic [SEQ_W-1:0]      class_seq;
    logic [BYTE_CNT_W-1:0] offset;     // region offset of the first payload byte
    logic [LEN_W-1:0]      len_m1;
    logic [31:0]           trailer;    // CRC-32 field as received
    logic [31:0]           crc;        // CRC-32 of the payload as received
  } hold_rec_t;

  // Patch of one beat of a held payload in the reorder store
  typedef struct packed {
    logic [CLASS_W-1:0]          cls;
    logic [SEQ_W-1:0]            class_seq;
    logic [LEN_W-BEAT_W_LOG-1:0] beat;       // beat of the payload
  } patch_addr_t;

  // Late verdict on a held fragment
  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [SEQ_W-1:0]   seq;
    logic [SEQ_W-1:0]   class_seq;
    logic               deliver;    // recovered; otherwise released
  } harq_verdict_t;

  // REGISTERS
  typedef struct packed {
    logic [15:0] enter_above;  // corrected symbols per codeword, unsigned 8.8
    logic [15:0] leave_below;  // unsigned 8.8
    logic [7:0] hold_bursts;
    logic [FRAG_UNITS_W-1:0] frag_units_m1;
  } la_row_t;

  typedef struct packed {
    // link control
    logic                                      link_en;
    logic                                      role_responder;
    // traffic
    logic [BYTE_CNT_W-1:0]                     burst_max;
    logic [FRAG_UNITS_W-1:0]                   frag_units_m1;
    logic                                      fec_adaptive;
    fec_mode_e                                 fec_fixed;
    fec_mode_e                                 fec_initial;
    logic                                      fec_harq;        // HARQ offered at the next link-up
    logic [NUM_CLASSES_MAX-1:0]                class_en;
    logic [NUM_CLASSES_MAX-1:0][15:0]          drr_quantum;
    logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] tx_limit;
    logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] rx_cap;
    logic [FRAME_LEN_W-1:0]                    max_frame;
    logic [TIME_US_W-1:0]                      lifetime_us;
    logic [15:0]                               us_prescale;
    logic [CYCLE_W-1:0]                        flush_idle;
    // exchange timing, cycles
    logic [CYCLE_W-1:0]                        preamble;
    logic [CYCLE_W-1:0]                        turnaround;
    logic [CYCLE_W-1:0]                        timeout_init;
    logic [CYCLE_W-1:0]                        timeout_resp;
    logic [CYCLE_W-1:0]                        rx_hold_max;
    logic [7:0]                                tries;
    // adaptation
    la_row_t [NUM_MODES-1:0]                   la_row;
    logic [15:0]                               la_fail_limit;   // failed fraction, unsigned 0.16
    logic [3:0]                                la_shift;        // smoothing weight 2^-shift
  } cfg_t;

  // Counter increments, one lane per counter (see CNT_* below)
  localparam int unsigned NUM_CNT = 45;
  localparam int unsigned CNT_INC_W = 16;

  typedef enum logic [5:0] {
    CNT_GOODPUT_BYTES   = 6'd0,   // payload bytes delivered to egress ports
    CNT_FRAG_SENT       = 6'd1,
    CNT_FRAG_RESENT     = 6'd2,
    CNT_FRAG_EXPIRED    = 6'd3,
    CNT_CW_CORRECTED    = 6'd4,   // codewords with at least one correction
    CNT_CW_FAILED       = 6'd5,
    CNT_SYM_CORRECTED   = 6'd6,
    CNT_HDR_FAIL        = 6'd7,   // burst headers failed
    CNT_FHDR_FAIL       = 6'd8,   // fragment headers failed
    CNT_CRC_FAIL        = 6'd9,   // fragments failing CRC or a failed codeword
    CNT_DUP_DROP        = 6'd10,
    CNT_TIMEOUT         = 6'd11,
    CNT_LINK_DOWN       = 6'd12,
    CNT_ACK_FAIL        = 6'd13,
    CNT_EPOCH_DROP      = 6'd14,  // bursts of another epoch
    CNT_BURST_TX        = 6'd15,
    CNT_BURST_RX        = 6'd16,
    CNT_FRAG_RCVD       = 6'd17,  // good fragments written to the reorder store
    CNT_SKIP_SENT       = 6'd18,
    CNT_SKIP_RCVD       = 6'd19,
    CNT_FRAME_BAD       = 6'd20,  // frames delivered with tuser set
    CNT_RX_NOSPACE      = 6'd21,  // fragments dropped for lack of store space
    CNT_UNSENT_EXPIRED  = 6'd22,  // unsent fragments expired at a queue head
    CNT_FRAME_IN        = 6'd23,  // frames accepted on the ingress ports
    CNT_DROP_C0         = 6'd24,  // per-class drops at the reorder store
    CNT_DROP_C1         = 6'd25,
    CNT_DROP_C2         = 6'd26,
    CNT_DROP_C3         = 6'd27,
    CNT_ACK_ONLY_TX     = 6'd28,  // bursts sent without fragments
    CNT_TRUNC_RX        = 6'd29,  // bursts cut off or over the hold limit
    CNT_SETUP_TX        = 6'd30,
    CNT_RESTART         = 6'd31,  // SETUP heard while linked that restarted the link
    CNT_LDN_DROP_C0     = 6'd32,  // per-class sent fragments dropped at a link-down
    CNT_LDN_DROP_C1     = 6'd33,
    CNT_LDN_DROP_C2     = 6'd34,
    CNT_LDN_DROP_C3     = 6'd35,
    CNT_CW_KEPT         = 6'd36,
    CNT_CW_NOT_KEPT     = 6'd37,  // failed codewords not kept
    CNT_FRAG_HELD       = 6'd38,
    CNT_HELD_RECOVERED  = 6'd39,
    CNT_HELD_RELEASED   = 6'd40,
    CNT_IR_SENT         = 6'd41,
    CNT_IR_ACCEPTED     = 6'd42,
    CNT_IR_REJECTED     = 6'd43,
    CNT_CW_FAILED_AGAIN = 6'd44   // kept codewords that failed again at the replay
  } cnt_id_e;

  typedef logic [NUM_CNT-1:0][CNT_INC_W-1:0] cnt_inc_t;

  // Interrupt sources
  localparam int unsigned NUM_IRQ = 9;
  localparam int unsigned IRQ_LINK_UP = 0;
  localparam int unsigned IRQ_LINK_DOWN = 1;
  localparam int unsigned IRQ_TIMEOUT = 2;
  localparam int unsigned IRQ_HDR_FAIL = 3;
  localparam int unsigned IRQ_CRC_FAIL = 4;
  localparam int unsigned IRQ_MODE_CHANGE = 5;
  localparam int unsigned IRQ_EXPIRED = 6;
  localparam int unsigned IRQ_ACK_FAIL = 7;
  localparam int unsigned IRQ_RX_DROP = 8;

  // Live status seen by registers
  typedef struct packed {
    link_state_e             link_state;
    logic [EPOCH_W-1:0]      epoch;
    fec_mode_e               tx_mode;
    fec_mode_e               rx_mode;
    fec_mode_e               req_mode;
    logic [FRAG_UNITS_W-1:0] tx_frag_units_m1;
    logic [15:0]             ack_lat_last;
    logic                    ack_lat_valid;     // ack_lat_last updated this cycle
    logic                    harq;              // HARQ active on the link
  } status_t;

  // SEQUENCE ARITHMETIC

  // a precedes b in serial-number order
  function automatic logic seq_lt(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  // Store blocks taken by a payload of len_m1 + 1 bytes
  /* verilator lint_off UNUSEDSIGNAL */
  // The low byte of the length does not change the block count
  function automatic logic [FRAG_BLKS_W-1:0] len_blocks(logic [LEN_W-1:0] len_m1);
    return FRAG_BLKS_W'(len_m1[LEN_W-1:8]) + FRAG_BLKS_W'(1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Region bytes of a fragment slot: header, payload and CRC padded to four
  // bytes, at least SLOT_MIN_BYTES
  function automatic logic [12:0] slot_bytes(logic [LEN_W-1:0] len_m1);
    logic [12:0] raw;
    raw = 13'(CODE_BLOCK_BYTES) + {1'b0, (len_m1 | 12'h3)} + 13'd1 + 13'(CRC32_BYTES);
    return (raw < 13'(SLOT_MIN_BYTES)) ? 13'(SLOT_MIN_BYTES) : raw;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
