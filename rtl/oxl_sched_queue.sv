// Descriptor pool and per-bank request queues
//
// Every bank has a read queue and a write queue, each a FIFO linked through
// the 128-entry descriptor pool by next pointers. Rank and bank are implied
// by the queue an entry is linked into, so the pool does not store them. The head of each queue is
// copied into its own register so arbitration never reads the pool. A pop
// reloads the head from the pool entry its next pointer names, and at most
// one CAS pop and one drop pop happen per cycle, on different queues. Each
// queue also counts the neighbours in it that differ in row, which tells the
// row-hit limit whether a miss waits behind the head, and likewise the
// neighbours that differ in requester, which lifts the blacklist demotion of
// a head that another requester waits behind. Every queued read is compared
// against the read age limit for the drain exit.
module oxl_sched_queue
  import oxl_pkg::*;
  import oxl_sched_pkg::*;
#(
    parameter int unsigned NUM_BANKS = BANKS
) (
    input logic clk,
    input logic rst_n,

    input logic                  rd_enq_valid,
    input logic  [NUM_BANKS-1:0] rd_enq_bank,
    input desc_t                 rd_enq,
    input logic                  wr_enq_valid,
    input logic  [NUM_BANKS-1:0] wr_enq_bank,
    input desc_t                 wr_enq,

    input logic                 cas_pop_valid,
    input logic                 cas_pop_write,
    input logic [NUM_BANKS-1:0] cas_pop_bank,
    input logic                 drop_pop_valid,
    input logic [NUM_BANKS-1:0] drop_pop_bank,

    input logic [REQUESTERS-1:0] blacklist,
    input logic [     AGE_W-1:0] rd_age_limit,

    output head_t [NUM_BANKS-1:0] rd_head,
    output head_t [NUM_BANKS-1:0] wr_head,
    output logic                  read_waited
);

  localparam int unsigned QUEUES = 2 * NUM_BANKS;
  localparam int unsigned POOL = 2 ** TAG_W;
  localparam int unsigned BREAK_W = TAG_W + 1;

  // Pool
  logic [POOL-1:0][ROW_W-1:0] pool_row;
  logic [POOL-1:0][COL_W-1:0] pool_col;
  logic [POOL-1:0][REQ_W-1:0] pool_requester;
  logic [POOL-1:0] pool_merge;
  logic [POOL-1:0][TAG_W-1:0] pool_next;
  logic [POOL-1:0] pool_next_hit;
  logic [POOL-1:0] pool_next_same;
  logic [POOL-1:0][AGE_W-1:0] pool_age;

  // Queue state
  head_t [QUEUES-1:0] head;
  logic [QUEUES-1:0][TAG_W-1:0] tail;
  logic [QUEUES-1:0][TAG_W-1:0] head_next;
  logic [QUEUES-1:0] head_next_same;

  logic [QUEUES-1:0] enq;
  logic [QUEUES-1:0] pop_cas;
  logic [QUEUES-1:0] pop_drop;
  logic [QUEUES-1:0] single;
  logic [QUEUES-1:0] link;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      if (q < NUM_BANKS) begin
        enq[q] = rd_enq_valid && rd_enq_bank[q];
        pop_cas[q] = cas_pop_valid && !cas_pop_write && cas_pop_bank[q];
        pop_drop[q] = 1'b0;
      end else begin
        enq[q] = wr_enq_valid && wr_enq_bank[q-NUM_BANKS];
        pop_cas[q] = cas_pop_valid && cas_pop_write && cas_pop_bank[q-NUM_BANKS];
        pop_drop[q] = drop_pop_valid && drop_pop_bank[q-NUM_BANKS];
      end
      single[q] = head[q].valid && head[q].tag == tail[q];
      link[q]   = enq[q] && head[q].valid && !((pop_cas[q] || pop_drop[q]) && single[q]);
    end
  end

  // Tail rows for the page-policy compare
  logic [TAG_W-1:0] rd_tail_sel;
  logic [TAG_W-1:0] wr_tail_sel;
  logic rd_link;
  logic wr_link;
  logic rd_same_row;
  logic wr_same_row;
  logic rd_same_requester;
  logic wr_same_requester;

  always_comb begin
    rd_tail_sel = '0;
    wr_tail_sel = '0;
    rd_link = 1'b0;
    wr_link = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_tail_sel |= rd_enq_bank[b] ? tail[b] : '0;
      wr_tail_sel |= wr_enq_bank[b] ? tail[NUM_BANKS+b] : '0;
      rd_link |= link[b];
      wr_link |= link[NUM_BANKS+b];
    end
    rd_same_row = rd_enq.row == pool_row[rd_tail_sel];
    wr_same_row = wr_enq.row == pool_row[wr_tail_sel];
    rd_same_requester = rd_enq.requester == pool_requester[rd_tail_sel];
    wr_same_requester = wr_enq.requester == pool_requester[wr_tail_sel];
  end

  // Refill reads for the two pop ports
  logic [TAG_W-1:0] cas_next;
  logic [TAG_W-1:0] drop_next;
  head_t cas_refill;
  head_t drop_refill;
  logic [TAG_W-1:0] cas_refill_next;
  logic [TAG_W-1:0] drop_refill_next;
  logic cas_refill_same;
  logic drop_refill_same;

  always_comb begin
    cas_next  = '0;
    drop_next = '0;
    for (int q = 0; q < QUEUES; q++) begin
      cas_next |= pop_cas[q] ? head_next[q] : '0;
      drop_next |= pop_drop[q] ? head_next[q] : '0;
    end
    cas_refill = '{
        valid: 1'b1,
        tag: cas_next,
        row: pool_row[cas_next],
        col: pool_col[cas_next],
        requester: pool_requester[cas_next],
        merge: pool_merge[cas_next],
        age: age_step(pool_age[cas_next]),
        next_hit: pool_next_hit[cas_next],
        mixed: 1'b0,
        shared: 1'b0
    };
    drop_refill = '{
        valid: 1'b1,
        tag: drop_next,
        row: pool_row[drop_next],
        col: pool_col[drop_next],
        requester: pool_requester[drop_next],
        merge: pool_merge[drop_next],
        age: age_step(pool_age[drop_next]),
        next_hit: pool_next_hit[drop_next],
        mixed: 1'b0,
        shared: 1'b0
    };
    cas_refill_next = pool_next[cas_next];
    drop_refill_next = pool_next[drop_next];
    cas_refill_same = pool_next_same[cas_next];
    drop_refill_same = pool_next_same[drop_next];
  end

  // Pool writes
  // The pool is payload only: an entry is written at enqueue before any
  // read, so it carries no reset.
  always_ff @(posedge clk) begin
    for (int e = 0; e < POOL; e++) begin
      pool_age[e] <= age_step(pool_age[e]);
    end

    if (rd_enq_valid) begin
      pool_row[rd_enq.tag] <= rd_enq.row;
      pool_col[rd_enq.tag] <= rd_enq.col;
      pool_requester[rd_enq.tag] <= rd_enq.requester;
      pool_merge[rd_enq.tag] <= rd_enq.kind == KIND_MERGE;
      pool_age[rd_enq.tag] <= '0;
    end
    if (wr_enq_valid) begin
      pool_row[wr_enq.tag] <= wr_enq.row;
      pool_col[wr_enq.tag] <= wr_enq.col;
      pool_requester[wr_enq.tag] <= wr_enq.requester;
      pool_merge[wr_enq.tag] <= wr_enq.kind == KIND_MERGE;
      pool_age[wr_enq.tag] <= '0;
    end

    if (rd_link) begin
      pool_next[rd_tail_sel] <= rd_enq.tag;
      pool_next_hit[rd_tail_sel] <= rd_same_row;
      pool_next_same[rd_tail_sel] <= rd_same_requester;
    end
    if (wr_link) begin
      pool_next[wr_tail_sel] <= wr_enq.tag;
      pool_next_hit[wr_tail_sel] <= wr_same_row;
      pool_next_same[wr_tail_sel] <= wr_same_requester;
    end
  end

  // Queue heads and tails
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    localparam bit IS_WRITE = q >= NUM_BANKS;

    // Rank and bank of the descriptor selected this queue outside
    /* verilator lint_off UNUSEDSIGNAL */
    desc_t in;
    /* verilator lint_on UNUSEDSIGNAL */
    logic same_row;
    logic same_requester;
    head_t refill;
    logic [TAG_W-1:0] refill_next;
    logic refill_same;
    head_t fresh;

    assign in = IS_WRITE ? wr_enq : rd_enq;
    assign same_row = IS_WRITE ? wr_same_row : rd_same_row;
    assign same_requester = IS_WRITE ? wr_same_requester : rd_same_requester;
    assign refill = pop_drop[q] ? drop_refill : cas_refill;
    assign refill_next = pop_drop[q] ? drop_refill_next : cas_refill_next;
    assign refill_same = pop_drop[q] ? drop_refill_same : cas_refill_same;
    assign fresh = '{
            valid: 1'b1,
            tag: in.tag,
            row: in.row,
            col: in.col,
            requester: in.requester,
            merge: in.kind == KIND_MERGE,
            age: '0,
            next_hit: 1'b0,
            mixed: 1'b0,
            shared: 1'b0
        };

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head[q] <= '0;
        tail[q] <= '0;
        head_next[q] <= '0;
        head_next_same[q] <= 1'b0;
      end else begin
        head[q].age <= age_step(head[q].age);

        if ((pop_cas[q] || pop_drop[q]) && single[q]) begin
          // Last entry leaves
          if (enq[q]) begin
            head[q] <= fresh;
            tail[q] <= in.tag;
          end else begin
            head[q].valid <= 1'b0;
          end
        end else if (pop_cas[q] || pop_drop[q]) begin
          // Successor moves up from the pool
          head[q] <= refill;
          if (refill.tag == tail[q]) begin
            head[q].next_hit <= enq[q] && same_row;
            head_next_same[q] <= enq[q] && same_requester;
            if (enq[q]) head_next[q] <= in.tag;
          end else begin
            head_next[q] <= refill_next;
            head_next_same[q] <= refill_same;
          end
          if (enq[q]) tail[q] <= in.tag;
        end else if (enq[q]) begin
          if (!head[q].valid) begin
            head[q] <= fresh;
          end else if (single[q]) begin
            head[q].next_hit <= same_row;
            head_next_same[q] <= same_requester;
            head_next[q] <= in.tag;
          end
          tail[q] <= in.tag;
        end
      end
    end
  end

  // Row and requester changes between neighbours
  logic [QUEUES-1:0][BREAK_W-1:0] breaks;
  logic [QUEUES-1:0][BREAK_W-1:0] requester_breaks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      breaks <= '0;
      requester_breaks <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        logic same_row;
        logic same_requester;
        logic popping;
        same_row = (q < NUM_BANKS) ? rd_same_row : wr_same_row;
        same_requester = (q < NUM_BANKS) ? rd_same_requester : wr_same_requester;
        popping = (pop_cas[q] || pop_drop[q]) && !single[q];
        breaks[q] <= breaks[q] + BREAK_W'(link[q] && !same_row) -
            BREAK_W'(popping && !head[q].next_hit);
        requester_breaks[q] <= requester_breaks[q] + BREAK_W'(link[q] && !same_requester) -
            BREAK_W'(popping && !head_next_same[q]);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_head[b] = head[b];
      wr_head[b] = head[NUM_BANKS+b];
      rd_head[b].mixed = |breaks[b];
      wr_head[b].mixed = |breaks[NUM_BANKS+b];
      rd_head[b].shared = |requester_breaks[b];
      wr_head[b].shared = |requester_breaks[NUM_BANKS+b];
    end
  end

  // Read age for the drain exit
  logic [TAG_W-1:0] rd_pop_tag;
  logic rd_pop;
  logic [POOL-1:0] read_queued;
  logic [POOL-1:0] read_old;

  always_comb begin
    rd_pop_tag = '0;
    rd_pop = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_pop |= pop_cas[b];
      rd_pop_tag |= pop_cas[b] ? head[b].tag : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_queued <= '0;
      read_old <= '0;
    end else begin
      if (rd_pop) read_queued[rd_pop_tag] <= 1'b0;
      if (rd_enq_valid) read_queued[rd_enq.tag] <= 1'b1;
      for (int e = 0; e < POOL; e++) begin
        read_old[e] <= read_queued[e] && pool_age[e] > rd_age_limit &&
            !blacklist[pool_requester[e]];
      end
    end
  end

  assign read_waited = |read_old;

endmodule
