// Checks for the frequent-row table
module oxl_refresh_hammer_chk
  import oxl_pkg::*;
  import oxl_refresh_pkg::*;
#(
    parameter  int unsigned NUM_BANKS = BANKS,
    localparam int unsigned FLAT_W    = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        act_valid,
    input logic                        upd_valid,
    input logic      [     FLAT_W-1:0] upd_flat,
    input frt_word_t                   word,
    input frt_word_t                   next_word,
    input logic      [FRT_ENTRIES-1:0] hit,
    input logic                        wb_valid,
    input logic                        wb_live,
    input frt_word_t                   wb_word,
    input logic                        post_valid
);

  localparam frt_word_t EMPTY = '0;

  // Shadow of every bank's word as it stands after each ACT. The word the
  // update stage works on must equal it, whatever path it took through the
  // RAM or the forwarding registers.
  frt_word_t                 shadow_q       [NUM_BANKS];
  logic      [NUM_BANKS-1:0] shadow_fresh_q;
  frt_word_t                 expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_fresh_q <= '0;
    end else if (clear) begin
      shadow_fresh_q <= '0;
    end else if (upd_valid) begin
      shadow_fresh_q[upd_flat] <= 1'b1;
    end
    if (upd_valid) shadow_q[upd_flat] <= next_word;
  end

  assign expected = shadow_fresh_q[upd_flat] ? shadow_q[upd_flat] : EMPTY;

  a_newest_word :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> word == expected)
  else $error("table update of bank %0d works on a stale word", upd_flat);

  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> $onehot0(hit));

  // Written words keep every entry at or above the spillover count and hold
  // each row at most once
  logic floor_ok;
  logic unique_ok;

  always_comb begin
    floor_ok  = 1'b1;
    unique_ok = 1'b1;
    for (int i = 0; i < FRT_ENTRIES; i++) begin
      if (wb_word.entry[i].valid && wb_word.entry[i].count < wb_word.spill) floor_ok = 1'b0;
      for (int j = i + 1; j < FRT_ENTRIES; j++) begin
        if (wb_word.entry[i].valid && wb_word.entry[j].valid &&
            wb_word.entry[i].row == wb_word.entry[j].row) begin
          unique_ok = 1'b0;
        end
      end
    end
  end

  a_spill_floor :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_live |-> floor_ok);

  a_rows_unique :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_live |-> unique_ok);

  a_post_has_act :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> $past(upd_valid));

  a_update_follows_act :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> $past(act_valid));

endmodule

bind oxl_refresh_frt oxl_refresh_hammer_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_hammer_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .act_valid (act_valid),
    .upd_valid (upd_valid_q),
    .upd_flat  (upd_flat_q),
    .word      (word),
    .next_word (next_word),
    .hit       (hit),
    .wb_valid  (wb_valid_q),
    .wb_live   (wb_live_q),
    .wb_word   (wb_word_q),
    .post_valid(post_valid)
);
