// Neckar-VR fault log: pending bits, two-level drain and 16-entry record FIFO
//
// Every fault source owns a pending bit that its event sets. A registered first level picks the
// lowest fault code in each rail or phase group, and the second level grants the first group in
// rail-then-phase order and writes one record per cycle into a shift-register FIFO whose entry 0
// is the head. The bit granted in a cycle is masked out of the first level in that same cycle, so
// no source is drained twice.
module nvr_prot_log
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS = 2,
    parameter int NUM_PHASES = 12,
    parameter int RAIL_SOURCES = 5,
    parameter int PHASE_SOURCES = 3,
    localparam int NUM_SOURCES = NUM_RAILS * RAIL_SOURCES + NUM_PHASES * PHASE_SOURCES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fault events
    input logic [ NUM_RAILS-1:0][ RAIL_SOURCES-1:0] i_rail_event,
    input logic [NUM_PHASES-1:0][PHASE_SOURCES-1:0] i_phase_event,
    input logic [NUM_PHASES-1:0]                    i_phase_rail,

    // Software access
    input logic i_pop,
    input logic i_overflow_clear,

    // Log state
    output logic [APB_DATA_W-1:0] o_head,
    output logic                  o_empty,
    output logic [   LOG_PTR_W:0] o_count,
    output logic                  o_overflow,

    // Drain, in priority order of the sources
    output logic [NUM_SOURCES-1:0] o_pending,
    output logic                   o_push,
    output logic [NUM_SOURCES-1:0] o_push_source,
    output logic [ APB_DATA_W-1:0] o_push_record
);

  localparam int NUM_GROUPS = NUM_RAILS + NUM_PHASES;
  localparam int PHASE_BASE_INDEX = NUM_RAILS * RAIL_SOURCES;
  localparam int TIME_W = STAMP_W + STAMP_SHIFT;
  localparam logic [LOG_PTR_W:0] DEPTH = (LOG_PTR_W + 1)'(LOG_DEPTH);

  typedef struct packed {
    logic                   valid;
    fault_code_e            code;
    logic [RAIL_IDX_W-1:0]  rail;
    logic [PHASE_IDX_W-1:0] phase;
    logic [STAMP_W-1:0]     stamp;
  } record_t;

  // Pending bits
  logic    [ NUM_RAILS-1:0][ RAIL_SOURCES-1:0] rail_pending_r;
  logic    [ NUM_RAILS-1:0][ RAIL_SOURCES-1:0] rail_pending_nxt;
  logic    [NUM_PHASES-1:0][PHASE_SOURCES-1:0] phase_pending_r;
  logic    [NUM_PHASES-1:0][PHASE_SOURCES-1:0] phase_pending_nxt;
  logic    [ NUM_RAILS-1:0][ RAIL_SOURCES-1:0] rail_clear;
  logic    [NUM_PHASES-1:0][PHASE_SOURCES-1:0] phase_clear;
  logic                                        overflow_hit;
  logic                                        overflow_r;

  // First level, one pick per group
  logic    [ NUM_RAILS-1:0][ RAIL_SOURCES-1:0] rail_pick_r;
  logic    [ NUM_RAILS-1:0][ RAIL_SOURCES-1:0] rail_pick_nxt;
  logic    [NUM_PHASES-1:0][PHASE_SOURCES-1:0] phase_pick_r;
  logic    [NUM_PHASES-1:0][PHASE_SOURCES-1:0] phase_pick_nxt;

  // Second level
  logic    [NUM_GROUPS-1:0]                    request;
  logic    [NUM_GROUPS-1:0]                    first;
  logic    [NUM_GROUPS-1:0]                    grant;
  logic                                        room;
  logic                                        push;
  record_t                                     push_record;

  // Record FIFO
  record_t [ LOG_DEPTH-1:0]                    entry_r;
  record_t [ LOG_DEPTH-1:0]                    entry_nxt;
  logic    [   LOG_PTR_W:0]                    count_r;
  logic    [   LOG_PTR_W:0]                    count_nxt;
  logic    [   LOG_PTR_W:0]                    write_index;
  logic    [    TIME_W-1:0]                    time_r;

  // Group requests, rails first
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      request[r] = |rail_pick_r[r];
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      request[NUM_RAILS+p] = |phase_pick_r[p];
    end
  end

  // Second level, the first requesting group wins and a pop frees the slot a push needs
  always_comb begin
    logic earlier;
    earlier = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      first[g] = request[g] && !earlier;
      earlier |= request[g];
    end
  end

  assign room  = (count_r != DEPTH) || i_pop;
  assign push  = (request != '0) && room;
  assign grant = push ? first : '0;

  always_comb begin
    push_record = '0;
    push_record.valid = push;
    push_record.stamp = time_r[TIME_W-1-:STAMP_W];
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int k = 0; k < RAIL_SOURCES; k++) begin
        if (first[r] && rail_pick_r[r][k]) begin
          push_record.code = fault_code_e'(int'(FAULT_OV) + k);
          push_record.rail = RAIL_IDX_W'(r);
        end
      end
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int k = 0; k < PHASE_SOURCES; k++) begin
        if (first[NUM_RAILS+p] && phase_pick_r[p][k]) begin
          push_record.code  = fault_code_e'(int'(FAULT_STAGE) + k);
          push_record.rail  = (NUM_RAILS > 1) ? RAIL_IDX_W'(i_phase_rail[p]) : '0;
          push_record.phase = PHASE_IDX_W'(p);
        end
      end
    end
  end

  // Pending update and overflow
  always_comb begin
    overflow_hit = 1'b0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_clear[r] = grant[r] ? rail_pick_r[r] : '0;
      rail_pending_nxt[r] = (rail_pending_r[r] & ~rail_clear[r]) | i_rail_event[r];
      overflow_hit |= |(i_rail_event[r] & rail_pending_r[r] & ~rail_clear[r]);
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      phase_clear[p] = grant[NUM_RAILS+p] ? phase_pick_r[p] : '0;
      phase_pending_nxt[p] = (phase_pending_r[p] & ~phase_clear[p]) | i_phase_event[p];
      overflow_hit |= |(i_phase_event[p] & phase_pending_r[p] & ~phase_clear[p]);
    end
  end

  // First level picks from what stays pending after this cycle's grant
  always_comb begin
    logic [ RAIL_SOURCES-1:0] rail_left;
    logic [PHASE_SOURCES-1:0] phase_left;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_left = rail_pending_r[r] & ~rail_clear[r];
      rail_pick_nxt[r] = rail_left & (~rail_left + 1'b1);
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      phase_left = phase_pending_r[p] & ~phase_clear[p];
      phase_pick_nxt[p] = phase_left & (~phase_left + 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rail_pending_r  <= '0;
      phase_pending_r <= '0;
      rail_pick_r     <= '0;
      phase_pick_r    <= '0;
      overflow_r      <= 1'b0;
    end else begin
      rail_pending_r  <= rail_pending_nxt;
      phase_pending_r <= phase_pending_nxt;
      rail_pick_r     <= rail_pick_nxt;
      phase_pick_r    <= phase_pick_nxt;
      overflow_r      <= overflow_hit || (overflow_r && !i_overflow_clear);
    end
  end

  // Shift-register FIFO, entries past the count stay zero
  assign write_index = count_r - {{LOG_PTR_W{1'b0}}, i_pop};
  assign count_nxt   = count_r + {{LOG_PTR_W{1'b0}}, push} - {{LOG_PTR_W{1'b0}}, i_pop};

  always_comb begin
    for (int i = 0; i < LOG_DEPTH; i++) begin
      if (i_pop) begin
        entry_nxt[i] = (i == LOG_DEPTH - 1) ? '0 : entry_r[i+1];
      end else begin
        entry_nxt[i] = entry_r[i];
      end
      if (push && (write_index == (LOG_PTR_W + 1)'(i))) begin
        entry_nxt[i] = push_record;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
      count_r <= '0;
      time_r  <= '0;
    end else begin
      entry_r <= entry_nxt;
      count_r <= count_nxt;
      time_r  <= time_r + 1'b1;
    end
  end

  // Outputs
  always_comb begin
    o_head = '0;
    o_head[LOG_VALID_BIT] = entry_r[0].valid;
    o_head[LOG_CODE_LSB+:4] = entry_r[0].code;
    o_head[LOG_RAIL_BIT] = entry_r[0].rail;
    o_head[LOG_PHASE_LSB+:PHASE_IDX_W] = entry_r[0].phase;
    o_head[LOG_STAMP_LSB+:STAMP_W] = entry_r[0].stamp;
  end

  always_comb begin
    o_push_record = '0;
    o_push_record[LOG_VALID_BIT] = push_record.valid;
    o_push_record[LOG_CODE_LSB+:4] = push_record.code;
    o_push_record[LOG_RAIL_BIT] = push_record.rail;
    o_push_record[LOG_PHASE_LSB+:PHASE_IDX_W] = push_record.phase;
    o_push_record[LOG_STAMP_LSB+:STAMP_W] = push_record.stamp;
  end

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      o_pending[r*RAIL_SOURCES+:RAIL_SOURCES] = rail_pending_r[r];
      o_push_source[r*RAIL_SOURCES+:RAIL_SOURCES] = rail_clear[r];
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      o_pending[PHASE_BASE_INDEX+p*PHASE_SOURCES+:PHASE_SOURCES] = phase_pending_r[p];
      o_push_source[PHASE_BASE_INDEX+p*PHASE_SOURCES+:PHASE_SOURCES] = phase_clear[p];
    end
  end

  assign o_empty = !entry_r[0].valid;
  assign o_count = count_r;
  assign o_overflow = overflow_r;
  assign o_push = push;

`ifndef SYNTHESIS
  // verilog_format: off
  // FIFO never overflows or underflows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r != DEPTH || i_pop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= DEPTH);

  // Log count matches the entries
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |->
    count_r == $past(count_r + (LOG_PTR_W + 1)'(push) - (LOG_PTR_W + 1)'(i_pop)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty == (count_r == '0));
  for (genvar i = 0; i < LOG_DEPTH; i++) begin : g_entry_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_r[i].valid == ((LOG_PTR_W + 1)'(i) < count_r));
  end

  // One record per cycle, drained only from a pending source
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> $onehot(o_push_source));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_push_source & ~o_pending) == '0);

  // A pending bit falls only when its record is written
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> ($past(o_pending & ~o_push_source) & ~o_pending) == '0);

  // Every event leaves its source pending, or raises overflow if the source was still pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> ($past({i_phase_event, i_rail_event}) & ~o_pending) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({i_phase_event, i_rail_event} & o_pending & ~o_push_source) != '0 |=> overflow_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    overflow_r && !i_overflow_clear |=> overflow_r);

  // The head is the oldest record
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && (count_r == '0 || (i_pop && count_r == (LOG_PTR_W + 1)'(1))) |=>
    o_head == $past(o_push_record));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_pop && count_r != '0 |=> $stable(o_head));
  // verilog_format: on
`endif

endmodule
