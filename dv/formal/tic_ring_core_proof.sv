// Proof top of the commit bank ring alone, with commits placed freely wherever a bank is free.
module tic_ring_core_proof
  import tic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic commit_i,
    input logic sync_commit_i
);

  bank_t       cur;
  bank_t       bank;
  logic  [2:0] free;
  logic  [2:0] free_next;
  logic        sync_gap_ok;
  logic        sync_gap_ok_next;
  bank_t       tag;

  tic_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  tic_ctx_ring u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .commit_i          (commit_i),
      .sync_commit_i     (sync_commit_i),
      .cur_o             (cur),
      .bank_o            (bank),
      .free_o            (free),
      .sync_gap_ok_o     (sync_gap_ok),
      .free_next_o       (free_next),
      .sync_gap_ok_next_o(sync_gap_ok_next)
  );

  // The sequencer takes a commit only with a free bank, and a sync commit only past the gap.
  m_commit_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !commit_i || free != '0);

  m_sync_is_commit :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !sync_commit_i || (commit_i && sync_gap_ok));

  // SLOT TAGS
  assign tag = commit_i ? bank : cur;

  tic_ring_rule_check u_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tag_i   (tag),
      .free_i  (free),
      .commit_i(commit_i)
  );

  a_cur_is_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i || tag == cur);

  logic unused_core;
  assign unused_core = ^{free_next, sync_gap_ok_next};

endmodule
