// Commit bank ring with its hold counters and the spacing of sync commits.
module tic_ctx_ring
  import tic_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        commit_i,           // a commit is taken on this slot
    input  logic        sync_commit_i,      // the commit comes from a frame sync
    output bank_t       cur_o,              // tag of this slot when it has no commit
    output bank_t       bank_o,             // lowest-numbered free bank
    output logic  [2:0] free_o,             // free(n) of this slot
    output logic        sync_gap_ok_o,      // previous sync commit at least SYNC_GAP slots back
    output logic  [2:0] free_next_o,        // free(n + 1), after this slot's commit
    output logic        sync_gap_ok_next_o
);

  localparam int unsigned HOLD_W = $clog2(BANK_HOLD);
  localparam int unsigned AGE_W = $clog2(SYNC_GAP + 1);
  localparam logic [HOLD_W-1:0] HOLD_LOAD = HOLD_W'(BANK_HOLD - 1);
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(SYNC_GAP);

  bank_t                         cur_q;
  bank_t                         cur_d;
  logic  [BANKS-1:0][HOLD_W-1:0] hold_q;  // slots until a replaced bank is free
  logic  [BANKS-1:0][HOLD_W-1:0] hold_d;
  logic  [BANKS-1:0]             free_q;
  logic  [BANKS-1:0]             free_d;
  logic  [      2:0]             free_count_q;
  logic  [      2:0]             free_count_d;
  logic  [AGE_W-1:0]             sync_age_q;  // slots since the last sync commit, saturating
  logic  [AGE_W-1:0]             sync_age_d;

  // LOWEST FREE BANK
  always_comb begin
    bank_o = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (free_q[b]) begin
        bank_o = bank_t'(b);
      end
    end
  end

  // NEXT RING STATE
  assign cur_d = commit_i ? bank_o : cur_q;

  always_comb begin
    free_count_d = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (commit_i && bank_t'(b) == cur_q) begin
        hold_d[b] = HOLD_LOAD;
      end else if (hold_q[b] != '0) begin
        hold_d[b] = hold_q[b] - 1'b1;
      end else begin
        hold_d[b] = '0;
      end
      free_d[b]    = bank_t'(b) != cur_d && hold_d[b] == '0;
      free_count_d = free_count_d + 3'(free_d[b]);
    end
  end

  // SYNC SPACING
  always_comb begin
    if (sync_commit_i) begin
      sync_age_d = AGE_W'(1);
    end else if (sync_age_q != AGE_MAX) begin
      sync_age_d = sync_age_q + 1'b1;
    end else begin
      sync_age_d = sync_age_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q        <= '0;
      hold_q       <= '0;
      free_q       <= {{(BANKS - 1) {1'b1}}, 1'b0};
      free_count_q <= 3'(BANKS - 1);
      sync_age_q   <= AGE_MAX;
    end else begin
      cur_q        <= cur_d;
      hold_q       <= hold_d;
      free_q       <= free_d;
      free_count_q <= free_count_d;
      sync_age_q   <= sync_age_d;
    end
  end

  assign cur_o              = cur_q;
  assign free_o             = free_count_q;
  assign sync_gap_ok_o      = sync_age_q == AGE_MAX;
  assign free_next_o        = free_count_d;
  assign sync_gap_ok_next_o = sync_age_d == AGE_MAX;

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_CTX_RING_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // Tags of the last BANK_HOLD slots, newest first. The last stage samples a slot's bank up to
  // edge n + 14, so a bank tagged on any of them must not be written.
  bank_t [BANK_HOLD-1:0] tag_history_q;
  logic                  bank_in_use;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_history_q <= '0;
    end else begin
      tag_history_q <= {tag_history_q[BANK_HOLD-2:0], cur_d};
    end
  end

  always_comb begin
    bank_in_use = 1'b0;
    for (int i = 0; i < BANK_HOLD; i++) begin
      if (tag_history_q[i] == bank_o) begin
        bank_in_use = 1'b1;
      end
    end
  end

  `TIC_CTX_RING_ASSERT(a_commit_finds_bank, !commit_i || free_q != '0)
  `TIC_CTX_RING_ASSERT(a_commit_not_cur, !commit_i || bank_o != cur_q)
  `TIC_CTX_RING_ASSERT(a_commit_not_held, !commit_i || hold_q[bank_o] == '0)
  `TIC_CTX_RING_ASSERT(a_commit_bank_idle, !commit_i || !bank_in_use)
  `TIC_CTX_RING_ASSERT(a_cur_never_free, !free_q[cur_q])
  `TIC_CTX_RING_ASSERT(a_free_count, free_count_q == 3'($countones(free_q)))
  `TIC_CTX_RING_ASSERT(a_sync_commit_is_commit, !sync_commit_i || commit_i)

  // X checks have no meaning in a two-state proof.
`ifndef FORMAL
  `TIC_CTX_RING_ASSERT(a_state_known, !$isunknown({commit_i, sync_commit_i, cur_q, free_q,
                                                   sync_age_q}))
`endif

  `undef TIC_CTX_RING_ASSERT
`endif

endmodule
