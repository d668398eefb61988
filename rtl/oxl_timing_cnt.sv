// One timing down-counter with its legal-phase mask
//
// The count is the earliest legal nCK of the command class, measured from the
// start of the cycle after the current one, which is the cycle being decided.
// It drops by four each cycle and saturates at zero, and a broadcast command
// raises it to its own bound. The mask also folds in the commands on the
// broadcast this cycle, which the count only takes in at the next edge.
module oxl_timing_cnt
  import oxl_pkg::*;
  import oxl_timing_pkg::*;
#(
    parameter int unsigned W = T_W,
    parameter int unsigned SOURCES = 1,
    parameter int unsigned RESET_COUNT = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic     [SOURCES-1:0] hit,
    input  effect_t  [SOURCES-1:0] effect,
    output ph_mask_t               mask,
    output logic                   expired
);

  logic [      W-1:0]        count_q;
  logic [      W-1:0]        count_dec;
  logic [      W-1:0]        raise;
  logic                      raise_valid;

  // Narrow counters saturate a bound that does not fit
  logic [SOURCES-1:0][W-1:0] value;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    if (W < T_W) begin : g_narrow
      assign value[s] = (effect[s].offset > tval_t'((1 << W) - 1)) ? '1 : W'(effect[s].offset);
    end else begin : g_full
      assign value[s] = W'(effect[s].offset);
    end
  end

  // Sources are exclusive by construction (checked in the timing checker),
  // so an AND-OR mux picks the raise value instead of a comparator chain.
  always_comb begin
    raise = '0;
    raise_valid = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      if (hit[s] && effect[s].valid) begin
        raise_valid = 1'b1;
        raise = raise | value[s];
      end
    end
  end

  assign count_dec = (count_q > W'(NCK_PER_CYCLE)) ? count_q - W'(NCK_PER_CYCLE) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= W'(RESET_COUNT);
    end else if (raise_valid && raise > count_dec) begin
      count_q <= raise;
    end else begin
      count_q <= count_dec;
    end
  end

  // Mask from the count, then from this cycle's broadcast
  always_comb begin
    for (int q = 0; q < NCK_PER_CYCLE; q++) begin
      mask[q] = count_q <= W'(q);
    end
    mask[MASK_AHEAD] = count_q <= W'(2 * NCK_PER_CYCLE - 1);
    for (int s = 0; s < SOURCES; s++) begin
      if (hit[s] && effect[s].valid) mask = mask & effect[s].mask;
    end
  end

  assign expired = (count_q == '0);

endmodule
