// Transmit store free list under an ingress that takes, links and returns chains at random.
module bnh_txbuf_free_fv
  import bnh_pkg::*;
#(
    parameter int unsigned BLOCKS = 16,
    parameter int unsigned CHAINS = 2,  // chains the ingress builds at once
    parameter int unsigned CHAIN_MAX = FRAG_BLKS_MAX,  // blocks per chain
    localparam int unsigned BLK_AW = $clog2(BLOCKS),
    localparam int unsigned SEL_W = (CHAINS > 1) ? $clog2(CHAINS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Environment choices
    input logic              any_pop,
    input logic [ SEL_W-1:0] any_pop_chain,
    input logic              any_splice,
    input logic [ SEL_W-1:0] any_splice_chain,
    input logic              any_fetch,
    input logic [BLK_AW-1:0] any_fetch_addr
);

  localparam int unsigned QUIET_MAX = 3;  // quiet cycles until a counted free block is at the head
  localparam int unsigned QUIET_W = 3;
  localparam int unsigned CNT_W = BLK_AW + 1;

  // DESIGN UNDER PROOF
  logic                   free_valid;
  logic [     BLK_AW-1:0] free_blk;
  logic                   free_pop;
  logic                   link_valid;
  logic [     BLK_AW-1:0] link_from;
  logic [     BLK_AW-1:0] link_to;
  logic                   link_ready;
  logic                   splice_valid;
  logic [     BLK_AW-1:0] splice_first;
  logic [     BLK_AW-1:0] splice_last;
  logic [FRAG_BLKS_W-1:0] splice_nblk;
  logic                   splice_ready;
  logic [     BLK_AW-1:0] fetch_link_rd_data;
  logic [       BLK_AW:0] free_blocks;

  bnh_txbuf_free #(
      .BLOCKS(BLOCKS)
  ) u_free (
      .clk               (clk),
      .rst_n             (rst_n),
      .free_valid        (free_valid),
      .free_blk          (free_blk),
      .free_pop          (free_pop),
      .link_valid        (link_valid),
      .link_from         (link_from),
      .link_to           (link_to),
      .link_ready        (link_ready),
      .splice_valid      (splice_valid),
      .splice_first      (splice_first),
      .splice_last       (splice_last),
      .splice_nblk       (splice_nblk),
      .splice_ready      (splice_ready),
      .fetch_link_rd_en  (any_fetch),
      .fetch_link_rd_addr(any_fetch_addr),
      .fetch_link_rd_data(fetch_link_rd_data),
      .free_blocks       (free_blocks)
  );

  // WATCHED BLOCK
  // A register that only holds its value is any block the proof chooses
  logic [BLK_AW-1:0] watch_blk;

  always_ff @(posedge clk) begin
    watch_blk <= watch_blk;
  end

  // INGRESS MODEL
  // Chains grow one popped block at a time, the link written as the block is
  // taken, and go back whole through the splice port.
  logic [CHAINS-1:0]                  chain_watch;  // chain holds the watched block
  logic [CHAINS-1:0][     BLK_AW-1:0] chain_first;
  logic [CHAINS-1:0][     BLK_AW-1:0] chain_last;
  logic [CHAINS-1:0][FRAG_BLKS_W-1:0] chain_nblk;
  logic                               watch_owned;
  logic [ CNT_W-1:0]                  owned_count;
  logic                               chain_room;
  logic                               splice_go;

  assign chain_room = (chain_nblk[any_pop_chain] != FRAG_BLKS_W'(CHAIN_MAX));
  assign free_pop = any_pop && free_valid && chain_room;
  assign link_valid = free_pop && (chain_nblk[any_pop_chain] != '0);
  assign link_from = chain_last[any_pop_chain];
  assign link_to = free_blk;

  assign splice_valid = any_splice && (chain_nblk[any_splice_chain] != '0) &&
                        !(free_pop && (any_pop_chain == any_splice_chain));
  assign splice_first = chain_first[any_splice_chain];
  assign splice_last = chain_last[any_splice_chain];
  assign splice_nblk = chain_nblk[any_splice_chain];
  assign splice_go = splice_valid && splice_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_watch <= '0;
      chain_first <= '0;
      chain_last  <= '0;
      chain_nblk  <= '0;
    end else begin
      if (free_pop) begin
        if (free_blk == watch_blk) begin
          chain_watch[any_pop_chain] <= 1'b1;
        end
        chain_last[any_pop_chain] <= free_blk;
        chain_nblk[any_pop_chain] <= chain_nblk[any_pop_chain] + FRAG_BLKS_W'(1);
        if (chain_nblk[any_pop_chain] == '0) begin
          chain_first[any_pop_chain] <= free_blk;
        end
      end
      if (splice_go) begin
        chain_watch[any_splice_chain] <= 1'b0;
        chain_nblk[any_splice_chain]  <= '0;
      end
    end
  end

  always_comb begin
    watch_owned = 1'b0;
    owned_count = '0;
    for (int c = 0; c < CHAINS; c++) begin
      watch_owned = watch_owned || chain_watch[c];
      owned_count = owned_count + CNT_W'(chain_nblk[c]);
    end
  end

  // Watched block: any fixed block, and pops of other blocks while it is free
  logic [CNT_W-1:0] watch_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_wait <= '0;
    end else if (watch_owned) begin
      watch_wait <= '0;
    end else if (free_pop && (free_blk != watch_blk) && (watch_wait != '1)) begin
      watch_wait <= watch_wait + CNT_W'(1);
    end
  end

  // Quiet cycles with a free block counted but none at the head
  logic [QUIET_W-1:0] quiet_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count <= '0;
    end else if (free_valid || (free_blocks == '0)) begin
      quiet_count <= '0;
    end else if (!any_fetch && !splice_valid && (quiet_count != '1)) begin
      quiet_count <= quiet_count + QUIET_W'(1);
    end
  end

  // PROPERTIES
  // Only the proof's first cycle has a known value
  logic init_q = 1'b0;

  always_ff @(posedge clk) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  always_comb begin
    if (init_q && rst_n) begin
      assert (!(free_pop && (free_blk == watch_blk) && watch_owned));
      assert ((CNT_W'(free_blocks) + owned_count) == CNT_W'(BLOCKS));
      assert (watch_wait < CNT_W'(BLOCKS));
      assert (quiet_count <= QUIET_W'(QUIET_MAX));
    end
  end

`ifdef INDUCTION
  // SHADOW LOCATION OF EVERY BLOCK
  // Each block is fresh, in the prefetch queue, in the list at a position
  // from the head, or in a chain at a position from its first block. The
  // invariants below make the proof inductive; they are checked as well.
  localparam logic [2:0] LOC_FRESH = 3'd0;
  localparam logic [2:0] LOC_PF = 3'd1;
  localparam logic [2:0] LOC_LIST = 3'd2;
  localparam logic [2:0] LOC_CHAIN = 3'd4;  // plus the chain number
  localparam int unsigned POS_W = BLK_AW + 1;
  localparam int unsigned PF_DEPTH = 4;

  logic [BLOCKS-1:0][      2:0] loc;
  logic [BLOCKS-1:0][POS_W-1:0] pos;
  logic                         list_dec;

  assign list_dec = u_free.walk_ret || u_free.last_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc <= '0;
      pos <= '0;
    end else begin
      for (int b = 0; b < BLOCKS; b++) begin
        if ((loc[b] == LOC_LIST) && list_dec) begin
          pos[b] <= pos[b] - POS_W'(1);
        end
        if (u_free.pf_push && (u_free.pf_push_blk == BLK_AW'(b))) begin
          loc[b] <= LOC_PF;
        end
        if (free_pop && (free_blk == BLK_AW'(b))) begin
          loc[b] <= LOC_CHAIN + 3'(any_pop_chain);
          pos[b] <= POS_W'(chain_nblk[any_pop_chain]);
        end
        if (splice_go && (loc[b] == LOC_CHAIN + 3'(any_splice_chain))) begin
          loc[b] <= LOC_LIST;
          pos[b] <= POS_W'(u_free.list_count - (BLK_AW + 1)'(list_dec)) + pos[b];
        end
      end
    end
  end

  logic [BLK_AW-1:0] link[BLOCKS];
  logic [BLK_AW-1:0] pf_mem[PF_DEPTH];

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      link[b] = u_free.u_link.g_flops.mem[b];
    end
    for (int i = 0; i < PF_DEPTH; i++) begin
      pf_mem[i] = u_free.u_prefetch.mem[i];
    end
  end

  always_comb begin
    if (init_q && rst_n) begin
      logic [CNT_W-1:0] list_seen;
      logic [CNT_W-1:0] pf_seen;
      logic [CHAINS-1:0][CNT_W-1:0] chain_seen;
      list_seen  = '0;
      pf_seen    = '0;
      chain_seen = '0;

      // Hand-out only from the prefetch queue
      if (free_pop) begin
        assert (loc[free_blk] == LOC_PF);
      end

      assert (u_free.fresh_next <= (BLK_AW + 1)'(BLOCKS));
      assert (u_free.list_count <= (BLK_AW + 1)'(BLOCKS));
      assert (u_free.u_prefetch.wr_ptr == 2'(u_free.u_prefetch.rd_ptr + 2'(u_free.u_prefetch.count)));
      assert (u_free.u_prefetch.count <= 3'(PF_DEPTH));

      for (int b = 0; b < BLOCKS; b++) begin
        logic in_pf;
        in_pf = 1'b0;
        for (int i = 0; i < PF_DEPTH; i++) begin
          if ((i < int'(u_free.u_prefetch.count)) &&
              (pf_mem[2'(u_free.u_prefetch.rd_ptr + 2'(i))] == BLK_AW'(b))) begin
            in_pf = 1'b1;
          end
        end
        assert ((loc[b] == LOC_FRESH) == ((BLK_AW + 1)'(b) >= u_free.fresh_next));
        assert ((loc[b] == LOC_PF) == in_pf);
        assert ((loc[b] == LOC_FRESH) || (loc[b] == LOC_PF) || (loc[b] == LOC_LIST) ||
                (loc[b] == LOC_CHAIN) || ((CHAINS > 1) && (loc[b] == LOC_CHAIN + 3'd1)));
        if (loc[b] == LOC_LIST) begin
          list_seen = list_seen + CNT_W'(1);
          assert (pos[b] < u_free.list_count);
          if (pos[b] < u_free.list_count - (BLK_AW + 1)'(1)) begin
            assert (loc[link[b]] == LOC_LIST);
            assert (pos[link[b]] == pos[b] + POS_W'(1));
          end
        end
        for (int c = 0; c < CHAINS; c++) begin
          if (loc[b] == LOC_CHAIN + 3'(c)) begin
            chain_seen[c] = chain_seen[c] + CNT_W'(1);
            assert (pos[b] < POS_W'(chain_nblk[c]));
            if (pos[b] < POS_W'(chain_nblk[c]) - POS_W'(1)) begin
              assert (loc[link[b]] == LOC_CHAIN + 3'(c));
              assert (pos[link[b]] == pos[b] + POS_W'(1));
            end
          end
        end
        for (int o = 0; o < BLOCKS; o++) begin
          if ((o != b) && (loc[o] == loc[b]) && (loc[b] != LOC_FRESH) && (loc[b] != LOC_PF)) begin
            assert (pos[o] != pos[b]);
          end
        end
      end

      for (int i = 0; i < PF_DEPTH; i++) begin
        for (int j = 0; j < PF_DEPTH; j++) begin
          if ((i != j) && (i < int'(u_free.u_prefetch.count)) &&
              (j < int'(u_free.u_prefetch.count))) begin
            assert (pf_mem[2'(u_free.u_prefetch.rd_ptr + 2'(i))] !=
                    pf_mem[2'(u_free.u_prefetch.rd_ptr + 2'(j))]);
          end
        end
        if (i < int'(u_free.u_prefetch.count)) begin
          pf_seen = pf_seen + CNT_W'(1);
        end
      end

      assert (list_seen == u_free.list_count);
      if (u_free.list_count != '0) begin
        assert ((loc[u_free.list_head] == LOC_LIST) && (pos[u_free.list_head] == '0));
        assert ((loc[u_free.list_tail] == LOC_LIST) &&
                (pos[u_free.list_tail] == POS_W'(u_free.list_count - (BLK_AW + 1)'(1))));
      end
      if (u_free.walk_pend) begin
        assert (u_free.list_count >= (BLK_AW + 1)'(2));
        assert (!u_free.fresh_left);
        assert (u_free.u_prefetch.count < 3'(PF_DEPTH));
        assert (u_free.link_rd_data == link[u_free.list_head]);
      end
      // Quiet cycles: the first starts a list walk, the second returns it
      if (quiet_count >= QUIET_W'(2)) begin
        assert (free_valid || u_free.walk_pend);
      end
      if (quiet_count == QUIET_W'(3)) begin
        assert (free_valid);
      end

      // Blocks to be handed out before the watched one
      begin
        logic [CNT_W-1:0] ahead;
        ahead = '0;
        for (int i = 0; i < PF_DEPTH; i++) begin
          if ((i < int'(u_free.u_prefetch.count)) &&
              (pf_mem[2'(u_free.u_prefetch.rd_ptr + 2'(i))] == watch_blk)) begin
            ahead = CNT_W'(i);
          end
        end
        if (loc[watch_blk] == LOC_FRESH) begin
          ahead = CNT_W'(u_free.u_prefetch.count) + CNT_W'(watch_blk) - u_free.fresh_next;
        end
        if (loc[watch_blk] == LOC_LIST) begin
          ahead = CNT_W'(u_free.u_prefetch.count) + (CNT_W'(BLOCKS) - u_free.fresh_next) +
                  CNT_W'(pos[watch_blk]);
        end
        if (!watch_owned) begin
          assert ((watch_wait + ahead) < CNT_W'(BLOCKS));
        end
      end

      for (int c = 0; c < CHAINS; c++) begin
        assert (chain_seen[c] == CNT_W'(chain_nblk[c]));
        assert (chain_watch[c] == (loc[watch_blk] == LOC_CHAIN + 3'(c)));
        if (chain_nblk[c] != '0) begin
          assert ((loc[chain_first[c]] == LOC_CHAIN + 3'(c)) && (pos[chain_first[c]] == '0));
          assert ((loc[chain_last[c]] == LOC_CHAIN + 3'(c)) &&
                  (pos[chain_last[c]] == POS_W'(chain_nblk[c]) - POS_W'(1)));
        end
      end
    end
  end
`endif

`ifdef COVER
  // Recycled hand-outs within the proof's depth: one taken off a list longer
  // than one block, and the watched block handed out a second time
  logic watch_popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_popped_q <= 1'b0;
    end else if (free_pop && (free_blk == watch_blk)) begin
      watch_popped_q <= 1'b1;
    end
  end

  always_comb begin
    cover (init_q && rst_n && watch_popped_q && free_pop && (free_blk == watch_blk));
    cover (init_q && rst_n && (owned_count == CNT_W'(BLOCKS)));
    cover (init_q && rst_n && free_pop && (free_blk == watch_blk) && (watch_wait == CNT_W'(BLOCKS - 1)));
    cover (init_q && rst_n && splice_go && (splice_nblk > 1) && (u_free.list_count > 1));
    cover (init_q && rst_n && free_pop && (u_free.fresh_next == (BLK_AW + 1)'(BLOCKS)) &&
           (u_free.list_count > 1));
  end
`endif

endmodule
