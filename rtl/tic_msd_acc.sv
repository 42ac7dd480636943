// Live and committed copy of one estimator state with its first-order recursion.

// Synthesis keeps the module apart, so that its loop is mapped against the clock on its own. Mapped
// inside the flattened block, the loop missed the clock, although it closes with margin in a unit run.
(* keep_hierarchy *)
module tic_msd_acc
  import tic_pkg::*;
#(
    parameter  bit          SIGNED = 1'b0,                        // arithmetic shift, for A
    parameter  bit          HELD   = 1'b1,                        // keep the state across a clear
    localparam int unsigned SHIFTS = BETA_K_MAX - BETA_K_MIN + 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [SHIFTS-1:0] select_i,    // one-hot k - BETA_K_MIN, zero for a plain sum
    input  acc_t              term_i,      // sample term scaled to the accumulator
    input  logic              add_i,
    input  logic              clear_i,     // clear, then add
    input  logic              commit_i,    // add, then commit
    input  logic              restore_i,   // restore, the slot is dropped
    output acc_t              held_o,      // as the last decision left it, zero without HELD
    output acc_t              committed_o  // zero from a clear to the next commit
);

`ifndef SYNTHESIS
  `define TIC_MSD_ACC_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;

  typedef struct packed {
    high_t sum;
    high_t sum_inc;
    logic  carry;
    logic  carry_inc;
  } compound_t;

  // A + B and A + B + 1 with their carries out
  function automatic compound_t compound_add(input high_t a, input high_t b);
    logic [HIGH_W:0] total;
    logic [HIGH_W:0] total_inc;
    compound_t result;
    total            = {1'b0, a} + {1'b0, b};
    total_inc        = {1'b0, a} + {1'b0, b} + (HIGH_W + 1)'(1);
    result.sum       = total[HIGH_W-1:0];
    result.sum_inc   = total_inc[HIGH_W-1:0];
    result.carry     = total[HIGH_W];
    result.carry_inc = total_inc[HIGH_W];
    return result;
  endfunction

  // LIVE STATE
  // The live state is S = {H + c, L}. The carry c out of the low half is registered instead of
  // being added into the high half, and the high half keeps H + 1 beside H, so the loop closes on a
  // multiplexer and two adders of half the width. H + 1 is only read while c is set.
  low_t  live_low_q;
  high_t live_high_q;
  high_t live_high_inc_q;
  logic  live_carry_q;
  acc_t  live;

  assign live = {live_carry_q ? live_high_inc_q : live_high_q, live_low_q};

  // SHIFT
  // The select is static over a window, so S >> k is one AND-OR level per bit instead of a
  // barrel shifter in the loop.
  acc_t shifted;

  always_comb begin
    shifted = '0;
    for (int unsigned index = 0; index < SHIFTS; index++) begin
      if (SIGNED) begin
        shifted |= {ACC_W{select_i[index]}} & acc_t'($signed(live) >>> (index + BETA_K_MIN));
      end else begin
        shifted |= {ACC_W{select_i[index]}} & (live >> (index + BETA_K_MIN));
      end
    end
  end

  // UPDATE
  // S - (S >> k) + t is one 3:2 compression of S, ~(S >> k) and t, then a carry-propagate add
  // whose low half takes the +1 of the two's complement as its carry in. With no select the same
  // adders give S + t.
  acc_t                  inverted;
  acc_t                  sum;
  logic      [ACC_W-2:0] carry;  // the carry out of the top bit is dropped
  compound_t             low_add;
  compound_t             high_add;

  assign inverted = ~shifted;
  assign sum = live ^ inverted ^ term_i;
  assign carry = (ACC_W - 1)'((live & inverted) | (live & term_i) | (inverted & term_i));
  assign low_add = compound_add(sum[LOW_W-1:0], {carry[LOW_W-2:0], 1'b0});
  assign high_add = compound_add(sum[ACC_W-1:LOW_W], carry[ACC_W-2:LOW_W-1]);

  // LIVE AND COMMITTED STATE
  // With HELD, a clear leaves the committed register as it was and only marks it, so the solver and
  // the tracker still read the state of the decision before it. Without HELD, the clear zeroes the
  // register and the mark stays at zero. A commit resolves the live state into the committed
  // register one cycle after the decision, and the outputs take the live state in that cycle, so
  // the commit is seen at the decision edge.
  acc_t committed_q;
  logic cleared_q;  // committed_q is stale and reads as zero
  logic pending_q;  // committed_q takes the live state at the next edge
  acc_t held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_low_q      <= '0;
      live_high_q     <= '0;
      live_high_inc_q <= '0;
      live_carry_q    <= 1'b0;
      committed_q     <= '0;
      cleared_q       <= 1'b0;
      pending_q       <= 1'b0;
    end else begin
      pending_q <= commit_i;
      if (clear_i && !HELD) begin
        committed_q <= '0;
      end else if (pending_q) begin
        committed_q <= live;
      end

      if (clear_i) begin
        live_low_q   <= add_i ? term_i[LOW_W-1:0] : '0;
        live_high_q  <= add_i ? term_i[ACC_W-1:LOW_W] : '0;
        live_carry_q <= 1'b0;
        cleared_q    <= HELD;
      end else if (restore_i) begin
        live_low_q   <= cleared_q ? '0 : committed_q[LOW_W-1:0];
        live_high_q  <= cleared_q ? '0 : committed_q[ACC_W-1:LOW_W];
        live_carry_q <= 1'b0;
      end else begin
        if (add_i) begin
          live_low_q      <= low_add.sum_inc;
          live_high_q     <= high_add.sum;
          live_high_inc_q <= high_add.sum_inc;
          live_carry_q    <= low_add.carry_inc;
        end
        if (commit_i) begin
          cleared_q <= 1'b0;
        end
      end
    end
  end

  assign held        = pending_q ? live : committed_q;
  assign held_o      = HELD ? held : '0;
  assign committed_o = cleared_q ? '0 : held;

  logic unused_low_add;
  assign unused_low_add = ^{low_add.sum, low_add.carry, high_add.carry, high_add.carry_inc};

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned WIDE_W = ACC_W + 2;

  logic signed [WIDE_W-1:0] exact;
  logic                     in_range;

  always_comb begin
    if (SIGNED) begin
      exact = WIDE_W'($signed(live)) - WIDE_W'($signed(shifted)) + WIDE_W'($signed(term_i));
      in_range = exact >= -(WIDE_W'(1) <<< (ACC_W - 1)) && exact < (WIDE_W'(1) <<< (ACC_W - 1));
    end else begin
      exact = WIDE_W'(live) - WIDE_W'(shifted) + WIDE_W'(term_i);
      in_range = exact >= 0 && exact < (WIDE_W'(1) <<< ACC_W);
    end
  end

  // Resolved shadow
  // A plain 48-bit copy of both states, which the split state must match in every cycle
  acc_t shadow_live_q;
  acc_t shadow_committed_q;
  logic shadow_cleared_q;
  acc_t shadow_shifted;
  acc_t shadow_next;

  always_comb begin
    shadow_shifted = '0;
    for (int unsigned index = 0; index < SHIFTS; index++) begin
      if (select_i[index] && SIGNED) begin
        shadow_shifted = acc_t'($signed(shadow_live_q) >>> (index + BETA_K_MIN));
      end else if (select_i[index]) begin
        shadow_shifted = shadow_live_q >> (index + BETA_K_MIN);
      end
    end
  end

  assign shadow_next = shadow_live_q - shadow_shifted + term_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_live_q      <= '0;
      shadow_committed_q <= '0;
      shadow_cleared_q   <= 1'b0;
    end else if (clear_i) begin
      shadow_live_q    <= add_i ? term_i : '0;
      shadow_cleared_q <= 1'b1;
    end else if (restore_i) begin
      shadow_live_q <= shadow_cleared_q ? '0 : shadow_committed_q;
    end else begin
      if (add_i) begin
        shadow_live_q <= shadow_next;
      end
      if (commit_i) begin
        shadow_committed_q <= add_i ? shadow_next : shadow_live_q;
        shadow_cleared_q   <= 1'b0;
      end
    end
  end

  `TIC_MSD_ACC_ASSERT(a_select_onehot, $onehot0(select_i))
  `TIC_MSD_ACC_ASSERT(a_one_action, $onehot0({clear_i, commit_i, restore_i}))
  `TIC_MSD_ACC_ASSERT(a_no_wrap, !(add_i && !clear_i && !restore_i) || in_range)
  `TIC_MSD_ACC_ASSERT(a_no_decision_pending, pending_q |-> !commit_i && !restore_i)
  `TIC_MSD_ACC_ASSERT(a_live_resolved, live == shadow_live_q)
  `TIC_MSD_ACC_ASSERT(a_held_resolved, held_o == (HELD ? shadow_committed_q : '0))
  `TIC_MSD_ACC_ASSERT(a_committed_resolved,
                      committed_o == (shadow_cleared_q ? '0 : shadow_committed_q))
  `TIC_MSD_ACC_ASSERT(a_clear_reads_zero, clear_i |=> committed_o == '0)
  `TIC_MSD_ACC_ASSERT(a_clear_keeps_held, clear_i |=> $stable(held_o))
  `TIC_MSD_ACC_ASSERT(a_commit_copies, commit_i |=> committed_o == live)
  `TIC_MSD_ACC_ASSERT(a_restore_copies, restore_i |=> live == committed_o)
  `TIC_MSD_ACC_ASSERT(a_committed_held, !commit_i |=> $stable(held_o))

  `undef TIC_MSD_ACC_ASSERT
`endif

endmodule
