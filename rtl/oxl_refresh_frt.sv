// Frequent-row table: a Misra-Gries summary of the ACTs of every bank
//
// Each bank owns one RAM word of 16 (row, count) entries and a spillover
// count. An ACT reads its bank's word in its broadcast cycle, the next cycle
// updates it and the cycle after writes it back, so one ACT a cycle is taken.
// Words still in flight are forwarded to a younger ACT of the same bank, and
// an entry that reaches the threshold posts a DRFM for its row.
module oxl_refresh_frt
  import oxl_pkg::*;
  import oxl_refresh_pkg::*;
#(
    parameter int unsigned RANKS_P = RANKS,
    parameter int unsigned BANKS_PER_RANK_P = BANKS_PER_RANK,
    localparam int unsigned NUM_BANKS = RANKS_P * BANKS_PER_RANK_P,
    localparam int unsigned IDX_W = (BANKS_PER_RANK_P > 1) ? $clog2(BANKS_PER_RANK_P) : 1,
    localparam int unsigned FLAT_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   act_valid,
    input  logic [     RANK_W-1:0] act_rank,
    input  logic [     BANK_W-1:0] act_bank,
    input  logic [      ROW_W-1:0] act_row,
    input  logic                   act_sample,
    input  logic                   window_tick,
    input  logic                   drfm_enable,
    input  logic [FRT_COUNT_W-1:0] threshold,
    input  logic [           15:0] window,
    output logic                   post_valid,
    output logic [     RANK_W-1:0] post_rank,
    output logic [     BANK_W-1:0] post_bank,
    output logic [      ROW_W-1:0] post_row
);

  localparam frt_word_t EMPTY = '0;

  // Window and clear. A word counts only while its bank's fresh bit is set.
  // These bits are flops and not an epoch bit in the word, because one epoch
  // bit reads a stale word as current once its bank has missed two clears.
  logic [         15:0] window_count_q;
  logic                 clear;
  logic [NUM_BANKS-1:0] fresh_q;

  assign clear = window_tick && (window <= 16'd1 || window_count_q >= window - 16'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count_q <= '0;
    end else if (clear) begin
      window_count_q <= '0;
    end else if (window_tick) begin
      window_count_q <= window_count_q + 16'd1;
    end
  end

  // Read stage
  logic      [FLAT_W-1:0] act_flat;
  logic                   rd_en;

  logic                   wb_valid_q;
  logic                   wb_live_q;
  logic      [FLAT_W-1:0] wb_flat_q;
  frt_word_t              wb_word_q;

  logic                   last_valid_q;
  logic                   last_live_q;
  logic      [FLAT_W-1:0] last_flat_q;
  frt_word_t              last_word_q;

  logic                   wr_en;

  assign act_flat = FLAT_W'(act_rank) * FLAT_W'(BANKS_PER_RANK_P) + FLAT_W'(IDX_W'(act_bank));
  assign wr_en = wb_valid_q && wb_live_q;
  assign rd_en = act_valid && !(wr_en && wb_flat_q == act_flat);

  logic              upd_valid_q;
  logic              upd_fresh_q;
  logic              upd_sample_q;
  logic [RANK_W-1:0] upd_rank_q;
  logic [BANK_W-1:0] upd_bank_q;
  logic [FLAT_W-1:0] upd_flat_q;
  logic [ ROW_W-1:0] upd_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= act_valid;
    end
  end

  // A clear in the read cycle means the update cycle already sees the new
  // window, so the word is taken as empty.
  always_ff @(posedge clk) begin
    if (act_valid) begin
      upd_fresh_q  <= fresh_q[act_flat] && !clear;
      upd_sample_q <= act_sample;
      upd_rank_q   <= act_rank;
      upd_bank_q   <= act_bank;
      upd_flat_q   <= act_flat;
      upd_row_q    <= act_row;
    end
  end

  frt_word_t rd_word;

  oxl_ram_1r1w #(
      .DEPTH(NUM_BANKS),
      .WIDTH(FRT_WORD_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(act_flat),
      .rd_data(rd_word),
      .wr_en  (wr_en),
      .wr_addr(wb_flat_q),
      .wr_data(wb_word_q),
      .wr_mask('1)
  );

  // Update stage: the newest copy of the word
  frt_word_t word;

  always_comb begin
    if (wb_valid_q && wb_flat_q == upd_flat_q) begin
      word = wb_live_q ? wb_word_q : EMPTY;
    end else if (last_valid_q && last_flat_q == upd_flat_q) begin
      word = last_live_q ? last_word_q : EMPTY;
    end else begin
      word = upd_fresh_q ? rd_word : EMPTY;
    end
  end

  // Parallel compare of all entries
  logic [FRT_ENTRIES-1:0]                  hit;
  logic [FRT_ENTRIES-1:0]                  free;
  logic [FRT_ENTRIES-1:0]                  hit_first;
  logic [FRT_ENTRIES-1:0]                  free_first;
  logic [FRT_ENTRIES-1:0]                  reach;
  logic [FRT_ENTRIES-1:0][FRT_COUNT_W-1:0] count_inc;
  logic [FRT_COUNT_W-1:0]                  spill_inc;
  logic [FRT_COUNT_W-1:0]                  threshold_less;
  logic                                    threshold_zero;
  logic                                    spill_reach;

  assign threshold_zero = (threshold == '0);
  assign threshold_less = threshold - FRT_COUNT_W'(1);

  for (genvar i = 0; i < FRT_ENTRIES; i++) begin : g_entry
    assign hit[i] = word.entry[i].valid && word.entry[i].row == upd_row_q;
    assign free[i] = !word.entry[i].valid || word.entry[i].count <= word.spill;
    assign count_inc[i] = (word.entry[i].count == FRT_COUNT_MAX) ? FRT_COUNT_MAX :
        word.entry[i].count + FRT_COUNT_W'(1);
    assign reach[i] = threshold_zero || word.entry[i].count >= threshold_less;
  end

  assign spill_inc   = (word.spill == FRT_COUNT_MAX) ? FRT_COUNT_MAX : word.spill + FRT_COUNT_W'(1);
  assign spill_reach = threshold_zero || word.spill >= threshold_less;
  assign hit_first   = hit & ~(hit - FRT_ENTRIES'(1));
  assign free_first  = free & ~(free - FRT_ENTRIES'(1));

  // New word and DRFM post
  frt_word_t next_word;
  logic      table_post;

  always_comb begin
    next_word  = word;
    table_post = 1'b0;
    if (|hit) begin
      for (int i = 0; i < FRT_ENTRIES; i++) begin
        if (hit_first[i]) begin
          next_word.entry[i].count = count_inc[i];
          if (drfm_enable && reach[i]) begin
            next_word.entry[i].count = word.spill;
            table_post = 1'b1;
          end
        end
      end
    end else if (|free) begin
      for (int i = 0; i < FRT_ENTRIES; i++) begin
        if (free_first[i]) begin
          next_word.entry[i].valid = 1'b1;
          next_word.entry[i].row   = upd_row_q;
          next_word.entry[i].count = spill_inc;
          if (drfm_enable && spill_reach) begin
            next_word.entry[i].count = word.spill;
            table_post = 1'b1;
          end
        end
      end
    end else begin
      next_word.spill = spill_inc;
    end
  end

  // Write-back and forwarding registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q   <= 1'b0;
      wb_live_q    <= 1'b0;
      last_valid_q <= 1'b0;
      last_live_q  <= 1'b0;
      fresh_q      <= '0;
    end else begin
      wb_valid_q   <= upd_valid_q;
      wb_live_q    <= upd_valid_q && !clear;
      last_valid_q <= wb_valid_q;
      last_live_q  <= wr_en && !clear;
      if (clear) begin
        fresh_q <= '0;
      end else if (wr_en) begin
        fresh_q[wb_flat_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q) begin
      wb_flat_q <= upd_flat_q;
      wb_word_q <= next_word;
    end
    if (wb_valid_q) begin
      last_flat_q <= wb_flat_q;
      last_word_q <= wb_word_q;
    end
  end

  // One post per ACT, from the table or the sampler
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_valid <= 1'b0;
    end else begin
      post_valid <= upd_valid_q && drfm_enable && (table_post || upd_sample_q);
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q) begin
      post_rank <= upd_rank_q;
      post_bank <= upd_bank_q;
      post_row  <= upd_row_q;
    end
  end

endmodule
