// Checks for the DRFM sampler
module oxl_refresh_sampler_chk #(
    parameter int unsigned          LFSR_W = 32,
    parameter int unsigned          STEPS  = 16,
    parameter logic        [LFSR_W:0] POLY_A = '0,
    parameter logic        [LFSR_W:0] POLY_B = '0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [LFSR_W-1:0] lfsr_a,
    input logic [LFSR_W-1:0] lfsr_b,
    input logic [LFSR_W-1:0] seed_a,
    input logic [LFSR_W-1:0] seed_b,
    input logic              seed_a_load,
    input logic              seed_b_load,
    input logic              seed_a_zero,
    input logic              seed_b_zero
);

  // Reference step, one position at a time
  function automatic logic [LFSR_W-1:0] advance(input logic [LFSR_W-1:0] state,
                                                input logic [LFSR_W-1:0] taps);
    logic [LFSR_W-1:0] next;
    next = state;
    for (int step = 0; step < STEPS; step++) begin
      next = {^(next & taps), next[LFSR_W-1:1]};
    end
    return next;
  endfunction

  a_a_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seed_a_load |=> lfsr_a == advance($past(lfsr_a), POLY_A[LFSR_W-1:0]))
  else $error("sampler LFSR A did not advance by %0d steps", STEPS);

  a_b_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seed_b_load |=> lfsr_b == advance($past(lfsr_b), POLY_B[LFSR_W-1:0]))
  else $error("sampler LFSR B did not advance by %0d steps", STEPS);

  a_a_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr_a != '0)
  else $error("sampler LFSR A reached the all-zero state");

  a_b_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr_b != '0)
  else $error("sampler LFSR B reached the all-zero state");

  a_a_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_a_load && seed_a != '0 |=> lfsr_a == $past(
      seed_a
  ) && !seed_a_zero);

  a_b_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_b_load && seed_b != '0 |=> lfsr_b == $past(
      seed_b
  ) && !seed_b_zero);

  a_a_zero_seed :
  assert property (@(posedge clk) disable iff (!rst_n) seed_a_load && seed_a == '0 |=> seed_a_zero);

  a_b_zero_seed :
  assert property (@(posedge clk) disable iff (!rst_n) seed_b_load && seed_b == '0 |=> seed_b_zero);

  a_a_flag_held :
  assert property (@(posedge clk) disable iff (!rst_n) !seed_a_load |=> $stable(seed_a_zero));

  a_b_flag_held :
  assert property (@(posedge clk) disable iff (!rst_n) !seed_b_load |=> $stable(seed_b_zero));

endmodule

bind oxl_refresh_sampler oxl_refresh_sampler_chk #(
    .LFSR_W(LFSR_W),
    .STEPS (PROB_W),
    .POLY_A(POLY_A),
    .POLY_B(POLY_B)
) u_sampler_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .lfsr_a     (lfsr_a_q),
    .lfsr_b     (lfsr_b_q),
    .seed_a     (seed_a),
    .seed_b     (seed_b),
    .seed_a_load(seed_a_load),
    .seed_b_load(seed_b_load),
    .seed_a_zero(seed_a_zero),
    .seed_b_zero(seed_b_zero)
);
