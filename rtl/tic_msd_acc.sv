// Live and committed copy of one estimator state with its first-order recursion.
module tic_msd_acc
  import tic_pkg::*;
#(
    parameter  bit          SIGNED = 1'b0,                        // arithmetic shift, for A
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
    output acc_t              held_o,      // as the last decision left it
    output acc_t              committed_o  // zero from a clear to the next commit
);

`ifndef SYNTHESIS
  `define TIC_MSD_ACC_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  acc_t live_q;
  acc_t committed_q;
  logic cleared_q;  // committed_q is stale and reads as zero
  acc_t shifted;
  acc_t inverted;
  acc_t sum;
  acc_t live_next;
  logic [ACC_W-2:0] carry;  // the carry out of the top bit is dropped

  // SHIFT
  // The select is static over a window, so S >> k is one AND-OR level per bit instead of a
  // barrel shifter in the loop.
  always_comb begin
    shifted = '0;
    for (int unsigned index = 0; index < SHIFTS; index++) begin
      if (SIGNED) begin
        shifted |= {ACC_W{select_i[index]}} & acc_t'($signed(live_q) >>> (index + BETA_K_MIN));
      end else begin
        shifted |= {ACC_W{select_i[index]}} & (live_q >> (index + BETA_K_MIN));
      end
    end
  end

  // UPDATE
  // S - (S >> k) + t is one 3:2 compression of S, ~(S >> k) and t, then a carry-propagate add
  // whose carry-in supplies the +1 of the two's complement. With no select the same adder gives
  // S + t.
  assign inverted = ~shifted;
  assign sum = live_q ^ inverted ^ term_i;
  assign carry = (ACC_W - 1)'((live_q & inverted) | (live_q & term_i) | (inverted & term_i));
  assign live_next = sum + {carry, 1'b1};

  // LIVE AND COMMITTED STATE
  // A clear leaves the committed register as it was and only marks it, so the solver and the
  // tracker still read the state of the decision before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      committed_q <= '0;
      cleared_q   <= 1'b0;
    end else if (clear_i) begin
      live_q    <= add_i ? term_i : '0;
      cleared_q <= 1'b1;
    end else if (restore_i) begin
      live_q <= cleared_q ? '0 : committed_q;
    end else begin
      if (add_i) begin
        live_q <= live_next;
      end
      if (commit_i) begin
        committed_q <= add_i ? live_next : live_q;
        cleared_q   <= 1'b0;
      end
    end
  end

  assign held_o      = committed_q;
  assign committed_o = cleared_q ? '0 : committed_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned WIDE_W = ACC_W + 2;

  logic signed [WIDE_W-1:0] exact;
  logic                     in_range;

  always_comb begin
    if (SIGNED) begin
      exact = WIDE_W'($signed(live_q)) - WIDE_W'($signed(shifted)) + WIDE_W'($signed(term_i));
      in_range = exact >= -(WIDE_W'(1) <<< (ACC_W - 1)) && exact < (WIDE_W'(1) <<< (ACC_W - 1));
    end else begin
      exact = WIDE_W'(live_q) - WIDE_W'(shifted) + WIDE_W'(term_i);
      in_range = exact >= 0 && exact < (WIDE_W'(1) <<< ACC_W);
    end
  end

  `TIC_MSD_ACC_ASSERT(a_select_onehot, $onehot0(select_i))
  `TIC_MSD_ACC_ASSERT(a_one_action, $onehot0({clear_i, commit_i, restore_i}))
  `TIC_MSD_ACC_ASSERT(a_no_wrap, !(add_i && !clear_i && !restore_i) || in_range)
  `TIC_MSD_ACC_ASSERT(a_clear_reads_zero, clear_i |=> committed_o == '0)
  `TIC_MSD_ACC_ASSERT(a_clear_keeps_held, clear_i |=> $stable(committed_q))
  `TIC_MSD_ACC_ASSERT(a_commit_copies, commit_i |=> committed_o == live_q)
  `TIC_MSD_ACC_ASSERT(a_restore_copies, restore_i |=> live_q == committed_o)
  `TIC_MSD_ACC_ASSERT(a_committed_held, !commit_i |=> $stable(committed_q))

  `undef TIC_MSD_ACC_ASSERT
`endif

endmodule
