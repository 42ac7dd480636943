// Digit selection of one radix-4 digit-recurrence stage, shared by the divider and the square root.
module tic_radix4_select #(
    parameter int unsigned TRIAL_W = 8,  // signed width of the trials
    parameter int unsigned REM_W   = 4   // width of the remainder passed on
) (
    input  logic        [  REM_W-1:0] shifted_i,   // partial remainder, taken when no trial fits
    input  logic signed [TRIAL_W-1:0] trial1_i,    // shifted_i less the term of digit 1
    input  logic signed [TRIAL_W-1:0] trial2_i,    // shifted_i less the term of digit 2
    input  logic signed [TRIAL_W-1:0] trial3_i,    // shifted_i less the term of digit 3
    output logic        [        1:0] digit_o,
    output logic        [  REM_W-1:0] remainder_o
);

  // The trials fall with the digit, so the largest digit whose trial is not negative is taken.
  always_comb begin
    if (!trial3_i[TRIAL_W-1]) begin
      digit_o     = 2'd3;
      remainder_o = REM_W'(trial3_i);
    end else if (!trial2_i[TRIAL_W-1]) begin
      digit_o     = 2'd2;
      remainder_o = REM_W'(trial2_i);
    end else if (!trial1_i[TRIAL_W-1]) begin
      digit_o     = 2'd1;
      remainder_o = REM_W'(trial1_i);
    end else begin
      digit_o     = 2'd0;
      remainder_o = shifted_i;
    end
  end

endmodule
