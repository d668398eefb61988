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
  logic [      W-1:0]        count_d;
  ph_mask_t                  mask_q;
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
  // so the raise value is an AND-OR of the taken sources.
  logic [SOURCES-1:0] take;

  always_comb begin
    raise = '0;
    for (int s = 0; s < SOURCES; s++) begin
      take[s] = hit[s] && effect[s].valid;
      raise   = raise | (value[s] & {W{take[s]}});
    end
  end

  assign raise_valid = |take;

  assign count_dec = (count_q > W'(NCK_PER_CYCLE)) ? count_q - W'(NCK_PER_CYCLE) : '0;
  assign count_d = (raise_valid && raise > count_dec) ? raise : count_dec;

  // The count mask is registered from the next count, so the issue stage
  // reads it straight from flops and only ANDs in this cycle's broadcast.
  function automatic ph_mask_t mask_of(input logic [W-1:0] count);
    ph_mask_t m;
    for (int q = 0; q < NCK_PER_CYCLE; q++) begin
      m[q] = count <= W'(q);
    end
    m[MASK_AHEAD] = count <= W'(2 * NCK_PER_CYCLE - 1);
    return m;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= W'(RESET_COUNT);
      mask_q  <= mask_of(W'(RESET_COUNT));
    end else begin
      count_q <= count_d;
      mask_q  <= mask_of(count_d);
    end
  end

  always_comb begin
    mask = mask_q;
    for (int s = 0; s < SOURCES; s++) begin
      mask = mask & (effect[s].mask | {MASK_W{!take[s]}});
    end
  end

  assign expired = (count_q == '0);

endmodule
