// Per-device leaky buckets and device marking
//
// Each of the twenty devices has an 8-bit bucket that rises by one for every
// corrected line with a correction in that device and leaks one step every
// leak interval. When a bucket rises to the threshold in a rank without a
// mark, we mark that device if auto-marking is on. A device other than the
// marked one that reaches the threshold is reported as a second failing
// device. A second device that dies outright in a marked rank gives poisoned
// lines and no corrections, so each rank also has a bucket of poisoned lines
// decoded with a mark, which reports a second device the same way. A software
// clear also empties the buckets of its rank, so that detection starts afresh
// after a repair.
module oxl_scrub_bucket
  import oxl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     hit_valid,
    input  logic                                     poison_valid,
    input  logic        [     RANK_W-1:0]            hit_rank,
    input  logic        [    DEVICES-1:0]            hit_dev_mask,
    input  logic        [LINE_ADDR_W-1:0]            hit_line,
    input  logic        [            7:0]            threshold,
    input  logic        [           23:0]            leak_interval,
    input  logic                                     auto_mark_enable,
    input  logic                                     sw_mark_set,
    input  logic                                     sw_mark_clear,
    input  logic        [     RANK_W-1:0]            sw_mark_rank,
    input  logic        [      DEV_W-1:0]            sw_mark_dev,
    output logic        [      RANKS-1:0]            mark_valid,
    output logic        [      RANKS-1:0][DEV_W-1:0] mark_dev,
    output logic                                     marked_valid,
    output err_record_t                              marked_rec,
    output logic                                     second_valid,
    output err_record_t                              second_rec
);

  typedef logic [7:0] bucket_t;

  localparam bucket_t BUCKET_MAX = 8'hFF;

  function automatic logic [DEVICES-1:0] device_bit(input logic [DEV_W-1:0] device);
    return DEVICES'(1) << device;
  endfunction

  // Input stage
  logic                   hit_q;
  logic                   poison_hit_q;
  logic [     RANK_W-1:0] hit_rank_q;
  logic [    DEVICES-1:0] hit_mask_q;
  logic [LINE_ADDR_W-1:0] hit_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_q        <= 1'b0;
      poison_hit_q <= 1'b0;
    end else begin
      hit_q        <= hit_valid;
      poison_hit_q <= poison_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid || poison_valid) begin
      hit_rank_q <= hit_rank;
      hit_mask_q <= hit_dev_mask;
      hit_line_q <= hit_line;
    end
  end

  // Leak timer
  logic [23:0] leak_timer_q;
  logic        leak_tick;
  logic        leak;

  // Count up and compare, so a shorter interval takes effect at once. The
  // leak step itself is registered to keep the compare off the bucket path.
  assign leak_tick = (leak_timer_q >= leak_interval);

  always_ff @(posedge clk) begin
    if (!rst_n || leak_tick) begin
      leak_timer_q <= 24'd1;
    end else begin
      leak_timer_q <= leak_timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leak <= 1'b0;
    end else begin
      leak <= leak_tick;
    end
  end

  // Bucket update
  bucket_t                   bucket_q       [RANKS] [DEVICES];
  logic    [    DEVICES-1:0] inc            [RANKS];
  logic    [    DEVICES-1:0] dec            [RANKS];
  logic    [    DEVICES-1:0] rise           [RANKS];
  logic    [      RANKS-1:0] clear_rank;
  bucket_t                   base           [RANKS] [DEVICES];
  bucket_t                   poison_bucket_q[RANKS];
  bucket_t                   poison_base    [RANKS];
  logic    [      RANKS-1:0] poison_inc;
  logic    [      RANKS-1:0] poison_dec;
  logic    [      RANKS-1:0] poison_rise;
  logic                      cross_q;
  logic                      poison_cross_q;
  logic    [     RANK_W-1:0] cross_rank_q;
  logic    [    DEVICES-1:0] cross_mask_q;
  logic    [LINE_ADDR_W-1:0] cross_line_q;

  logic                      sw_set_valid;

  assign sw_set_valid = sw_mark_set && (32'(sw_mark_dev) < DEVICES);

  // A clear restarts the buckets of its rank from the rises of its own cycle.
  // Both the update and the crossing are taken from the emptied bucket, so a
  // line reported in the last cycle of the MARK write cannot cross on the
  // count that the clear removed.
  always_comb begin
    for (int rank = 0; rank < RANKS; rank++) begin
      clear_rank[rank] = sw_mark_clear && !sw_set_valid && (32'(sw_mark_rank) == rank);
      for (int device = 0; device < DEVICES; device++) begin
        base[rank][device] = clear_rank[rank] ? '0 : bucket_q[rank][device];
        inc[rank][device] = hit_q && (32'(hit_rank_q) == rank) && hit_mask_q[device] &&
            (base[rank][device] != BUCKET_MAX);
        dec[rank][device] = leak && (base[rank][device] != '0);
        rise[rank][device] = inc[rank][device] && !dec[rank][device] &&
            ({1'b0, base[rank][device]} + 9'd1 == {1'b0, threshold});
      end
      poison_base[rank] = clear_rank[rank] ? '0 : poison_bucket_q[rank];
      poison_inc[rank] = poison_hit_q && (32'(hit_rank_q) == rank) &&
          (poison_base[rank] != BUCKET_MAX);
      poison_dec[rank] = leak && (poison_base[rank] != '0);
      poison_rise[rank] = poison_inc[rank] && !poison_dec[rank] &&
          ({1'b0, poison_base[rank]} + 9'd1 == {1'b0, threshold});
    end
  end

  always_ff @(posedge clk) begin
    for (int rank = 0; rank < RANKS; rank++) begin
      for (int device = 0; device < DEVICES; device++) begin
        if (!rst_n) begin
          bucket_q[rank][device] <= '0;
        end else if (inc[rank][device] && !dec[rank][device]) begin
          bucket_q[rank][device] <= base[rank][device] + 1'b1;
        end else if (dec[rank][device] && !inc[rank][device]) begin
          bucket_q[rank][device] <= base[rank][device] - 1'b1;
        end else if (clear_rank[rank]) begin
          bucket_q[rank][device] <= '0;
        end
      end
      if (!rst_n) begin
        poison_bucket_q[rank] <= '0;
      end else if (poison_inc[rank] && !poison_dec[rank]) begin
        poison_bucket_q[rank] <= poison_base[rank] + 1'b1;
      end else if (poison_dec[rank] && !poison_inc[rank]) begin
        poison_bucket_q[rank] <= poison_base[rank] - 1'b1;
      end else if (clear_rank[rank]) begin
        poison_bucket_q[rank] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cross_q        <= 1'b0;
      poison_cross_q <= 1'b0;
    end else begin
      cross_q        <= hit_q && (rise[hit_rank_q] != '0);
      poison_cross_q <= poison_hit_q && poison_rise[hit_rank_q];
    end
  end

  always_ff @(posedge clk) begin
    if (hit_q || poison_hit_q) begin
      cross_rank_q <= hit_rank_q;
      cross_mask_q <= rise[hit_rank_q];
      cross_line_q <= hit_line_q;
    end
  end

  // Marking decision
  logic [  RANKS-1:0]            mark_valid_q;
  logic [  RANKS-1:0][DEV_W-1:0] mark_dev_q;
  logic                          rank_marked;
  logic [DEVICES-1:0]            marked_bit;
  logic [  DEV_W-1:0]            first_device;
  logic                          sw_hits_rank;
  logic                          auto_mark;
  logic [DEVICES-1:0]            second_mask;
  logic                          poison_second;

  assign rank_marked  = mark_valid_q[cross_rank_q];
  assign marked_bit   = device_bit(mark_dev_q[cross_rank_q]);
  assign sw_hits_rank = (sw_set_valid || sw_mark_clear) && (sw_mark_rank == cross_rank_q);

  always_comb begin
    first_device = '0;
    for (int device = DEVICES - 1; device >= 0; device--) begin
      if (cross_mask_q[device]) begin
        first_device = DEV_W'(device);
      end
    end
  end

  // A software mark or clear of this rank in the same cycle wins, and the
  // crossing is not reported because its meaning changes with the mark. The
  // mark of the rank now, not the one its line was decoded with, decides
  // between marking and a second device, so a rank is never marked twice.
  always_comb begin
    auto_mark     = 1'b0;
    second_mask   = '0;
    poison_second = poison_cross_q && !sw_hits_rank;
    if (cross_q && !sw_hits_rank) begin
      if (rank_marked) begin
        second_mask = cross_mask_q & ~marked_bit;
      end else if (auto_mark_enable) begin
        auto_mark   = 1'b1;
        second_mask = cross_mask_q & ~device_bit(first_device);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_q <= '0;
      mark_dev_q   <= '0;
    end else begin
      for (int rank = 0; rank < RANKS; rank++) begin
        if (sw_set_valid && (32'(sw_mark_rank) == rank)) begin
          mark_valid_q[rank] <= 1'b1;
          mark_dev_q[rank]   <= sw_mark_dev;
        end else if (sw_mark_clear && (32'(sw_mark_rank) == rank)) begin
          mark_valid_q[rank] <= 1'b0;
          mark_dev_q[rank]   <= '0;
        end else if (auto_mark && (32'(cross_rank_q) == rank)) begin
          mark_valid_q[rank] <= 1'b1;
          mark_dev_q[rank]   <= first_device;
        end
      end
    end
  end

  // Marking records
  //
  // A poisoned line does not tell which device failed, so its SECOND_DEV
  // record carries the rank and line with an empty device mask.
  assign marked_valid        = auto_mark;
  assign marked_rec.kind     = EV_DEV_MARKED;
  assign marked_rec.addr     = line_to_addr(cross_line_q);
  assign marked_rec.rank     = cross_rank_q;
  assign marked_rec.dev_mask = device_bit(first_device);

  assign second_valid        = (second_mask != '0) || poison_second;
  assign second_rec.kind     = EV_SECOND_DEV;
  assign second_rec.addr     = line_to_addr(cross_line_q);
  assign second_rec.rank     = cross_rank_q;
  assign second_rec.dev_mask = second_mask;

  assign mark_valid          = mark_valid_q;
  assign mark_dev            = mark_dev_q;

endmodule
