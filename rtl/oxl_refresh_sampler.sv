// DRFM sampler: two 32-bit maximal-length LFSRs XOR-ed Gold-style
//
// Both registers are Fibonacci LFSRs (bit 0 leaves, the parity of the tapped
// bits enters at bit 31) that take PROB_W steps every cycle, so the low bits
// of one cycle are never drawn again in a nearby cycle. An ACT on the broadcast is
// sampled when the low half of the XOR of the two states is below the
// programmed probability. A seed write loads its register in the cycle of the
// pulse, and a zero seed is replaced by that register's reset value so that
// neither register can sit in the all-zero state.
module oxl_refresh_sampler #(
    parameter int unsigned              LFSR_W       = 32,
    parameter int unsigned              PROB_W       = 16,
    // x^32 + x^22 + x^2 + x + 1 and x^32 + x^26 + x^23 + x^22 + x^16 + x^12
    // + x^11 + x^10 + x^8 + x^7 + x^5 + x^4 + x^2 + x + 1, octal 40020000007
    // and 40460216667 in Table A-1 of the pseudorandom code generation thesis
    // (Appendix A, Octal Representation of Primitive Generator Polynomials)
    parameter logic        [  LFSR_W:0] POLY_A       = 33'o40020000007,
    parameter logic        [  LFSR_W:0] POLY_B       = 33'o40460216667,
    // Reset values, also loaded in place of a zero seed. Both are dense in
    // ones, so the low bits of the XOR are uniform from the first cycle.
    parameter logic        [LFSR_W-1:0] SEED_A_RESET = 32'h6A09_E667,
    parameter logic        [LFSR_W-1:0] SEED_B_RESET = 32'hBB67_AE85
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [LFSR_W-1:0] seed_a,
    input  logic [LFSR_W-1:0] seed_b,
    input  logic              seed_a_load,
    input  logic              seed_b_load,
    input  logic              enable,
    input  logic [PROB_W-1:0] prob,
    input  logic              act,
    output logic              sample,
    output logic [LFSR_W-1:0] gold,
    output logic              seed_a_zero,
    output logic              seed_b_zero
);

  localparam logic [LFSR_W-1:0] TAPS_A = POLY_A[LFSR_W-1:0];
  localparam logic [LFSR_W-1:0] TAPS_B = POLY_B[LFSR_W-1:0];
  localparam int unsigned STEPS = PROB_W;

  typedef logic [LFSR_W-1:0][LFSR_W-1:0] leap_t;

  // Leap-forward masks. Bit i of the state STEPS steps on is the parity of
  // the present state under mask i, which keeps each next-state bit one flat
  // XOR instead of a chain of STEPS feedback stages.
  function automatic leap_t leap_masks(input logic [LFSR_W-1:0] taps);
    leap_t             masks;
    logic [LFSR_W-1:0] feedback;
    for (int i = 0; i < LFSR_W; i++) masks[i] = LFSR_W'(1) << i;
    for (int step = 0; step < STEPS; step++) begin
      feedback = '0;
      for (int i = 0; i < LFSR_W; i++) begin
        if (taps[i]) feedback ^= masks[i];
      end
      for (int i = 0; i < LFSR_W - 1; i++) masks[i] = masks[i+1];
      masks[LFSR_W-1] = feedback;
    end
    return masks;
  endfunction

  localparam leap_t LEAP_A = leap_masks(TAPS_A);
  localparam leap_t LEAP_B = leap_masks(TAPS_B);

  logic [LFSR_W-1:0] lfsr_a_q;
  logic [LFSR_W-1:0] lfsr_b_q;
  logic [LFSR_W-1:0] leap_a;
  logic [LFSR_W-1:0] leap_b;

  always_comb begin
    for (int i = 0; i < LFSR_W; i++) begin
      leap_a[i] = ^(lfsr_a_q & LEAP_A[i]);
      leap_b[i] = ^(lfsr_b_q & LEAP_B[i]);
    end
  end

  // Step or load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_a_q    <= SEED_A_RESET;
      seed_a_zero <= 1'b0;
    end else if (seed_a_load) begin
      lfsr_a_q    <= (seed_a == '0) ? SEED_A_RESET : seed_a;
      seed_a_zero <= (seed_a == '0);
    end else begin
      lfsr_a_q <= leap_a;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_b_q    <= SEED_B_RESET;
      seed_b_zero <= 1'b0;
    end else if (seed_b_load) begin
      lfsr_b_q    <= (seed_b == '0) ? SEED_B_RESET : seed_b;
      seed_b_zero <= (seed_b == '0);
    end else begin
      lfsr_b_q <= leap_b;
    end
  end

  // Sample decision
  assign gold   = lfsr_a_q ^ lfsr_b_q;
  assign sample = enable && act && (gold[PROB_W-1:0] < prob);

endmodule
