// Ring rules of the commit banks, checked on the stream of slot tags.
module tic_ring_rule_check
  import tic_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input bank_t       tag_i,    // tag of slot n
    input logic  [2:0] free_i,   // free(n) as the ring reports it
    input logic        commit_i  // slot n must carry a commit
);

  // A commit on slot n writes its bank at edge n + 2, and slot m reads its bank at edges m + 4 to
  // m + 14, so the slots n - 11 to n - 1 must not carry the bank that slot n takes.
  localparam int unsigned FLIGHT = 11;

  bank_t [BANK_HOLD-1:0] tag_q;  // tag_q[i]: tag of slot n - 1 - i
  logic  [    BANKS-1:0] held;
  logic  [    BANKS-1:0] free_banks;
  bank_t                 lowest_free;
  logic                  new_tag;
  logic                  tag_in_flight;

  // Slots before slot 0 count as tagged with bank 0, the tag after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[BANK_HOLD-2:0], tag_i};
    end
  end

  // FREE BANKS
  // A bank replaced on slot m is held on slots m to m + 11.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      held[b] = 1'b0;
      for (int i = 0; i < BANK_HOLD - 1; i++) begin
        if (tag_q[i+1] == bank_t'(b) && tag_q[i] != bank_t'(b)) begin
          held[b] = 1'b1;
        end
      end
      free_banks[b] = bank_t'(b) != tag_q[0] && !held[b];
    end

    lowest_free = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (free_banks[b]) begin
        lowest_free = bank_t'(b);
      end
    end

    tag_in_flight = 1'b0;
    for (int i = 0; i < FLIGHT; i++) begin
      if (tag_q[i] == tag_i) begin
        tag_in_flight = 1'b1;
      end
    end
  end

  assign new_tag = tag_i != tag_q[0];

  // PROPERTIES
  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i == 3'($countones(free_banks)));

  a_commit_lowest_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !new_tag || (free_banks != '0 && tag_i == lowest_free));

  a_commit_bank_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !new_tag || !tag_in_flight);

  a_commit_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_i || new_tag);

endmodule
