// Proof harness for the fault log: nothing lost without overflow, FIFO count and head
module nvr_prot_log_fv
  import nvr_pkg::*;
#(
    parameter int NUM_RAILS = 2,
    parameter int NUM_PHASES = 3,
    parameter int RAIL_SOURCES = 5,
    parameter int PHASE_SOURCES = 3,
    localparam int NUM_SOURCES = NUM_RAILS * RAIL_SOURCES + NUM_PHASES * PHASE_SOURCES
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic [ NUM_RAILS-1:0][ RAIL_SOURCES-1:0] i_rail_event,
    input logic [NUM_PHASES-1:0][PHASE_SOURCES-1:0] i_phase_event,
    input logic [NUM_PHASES-1:0]                    i_phase_rail,
    input logic                                     i_pop,
    input logic                                     i_overflow_clear
);

  logic [ APB_DATA_W-1:0] head;
  logic                   empty;
  logic [    LOG_PTR_W:0] count;
  logic                   overflow;
  logic [NUM_SOURCES-1:0] pending;
  logic                   push;
  logic [NUM_SOURCES-1:0] push_source;
  logic [ APB_DATA_W-1:0] push_record;
  logic [NUM_SOURCES-1:0] event_flat;

  nvr_prot_log #(
      .NUM_RAILS    (NUM_RAILS),
      .NUM_PHASES   (NUM_PHASES),
      .RAIL_SOURCES (RAIL_SOURCES),
      .PHASE_SOURCES(PHASE_SOURCES)
  ) dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rail_event    (i_rail_event),
      .i_phase_event   (i_phase_event),
      .i_phase_rail    (i_phase_rail),
      .i_pop           (i_pop),
      .i_overflow_clear(i_overflow_clear),
      .o_head          (head),
      .o_empty         (empty),
      .o_count         (count),
      .o_overflow      (overflow),
      .o_pending       (pending),
      .o_push          (push),
      .o_push_source   (push_source),
      .o_push_record   (push_record)
  );

  // Events in the order of the pending vector
  assign event_flat = {i_phase_event, i_rail_event};

  // Previous cycle
  // The solver starts from this initial value, nothing else relies on one
  // verilator lint_off PROCASSINIT
  logic                   past_valid = 1'b0;
  // verilator lint_on PROCASSINIT
  logic                   reset_done;
  logic [NUM_SOURCES-1:0] pending_past;
  logic [NUM_SOURCES-1:0] event_past;
  logic [NUM_SOURCES-1:0] source_past;
  logic                   push_past;
  logic                   pop_past;
  logic                   overflow_past;
  logic                   overflow_clear_past;
  logic [    LOG_PTR_W:0] count_past;
  logic [ APB_DATA_W-1:0] record_past;
  logic [ APB_DATA_W-1:0] head_past;

  always_ff @(posedge i_clk) begin
    past_valid          <= 1'b1;
    reset_done          <= i_rst_n;
    pending_past        <= pending;
    event_past          <= event_flat;
    source_past         <= push_source;
    push_past           <= push;
    pop_past            <= i_pop;
    overflow_past       <= overflow;
    overflow_clear_past <= i_overflow_clear;
    count_past          <= count;
    record_past         <= push_record;
    head_past           <= head;
  end

  // Reset first, and software pops only a non-empty log
  always_comb begin
    if (!past_valid) assume (!i_rst_n);
    if (empty) assume (!i_pop);
  end

  always_comb begin
    if (past_valid && reset_done) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        // A pending bit is cleared only by writing its record
        if (pending_past[s] && !pending[s]) begin
          assert (push_past && source_past[s]);
        end

        // An event always leaves its source pending
        if (event_past[s]) begin
          assert (pending[s]);
        end

        // An event that found its source still pending and not written sets overflow
        if (event_past[s] && pending_past[s] && !(push_past && source_past[s])) begin
          assert (overflow);
        end
      end

      // Overflow is sticky until cleared
      if (overflow_past && !overflow_clear_past) begin
        assert (overflow);
      end

      // Count follows pushes and pops
      assert (count == count_past + (LOG_PTR_W + 1)'(push_past) - (LOG_PTR_W + 1)'(pop_past));

      // The head is the oldest record
      if (push_past && (count_past == '0)) begin
        assert (head == record_past);
      end
      if (push_past && pop_past && (count_past == (LOG_PTR_W + 1)'(1))) begin
        assert (head == record_past);
      end
      if (!pop_past && (count_past != '0)) begin
        assert (head == head_past);
      end
    end

    if (past_valid) begin
      assert (count <= (LOG_PTR_W + 1)'(LOG_DEPTH));
      assert (empty == (count == '0));
      assert (empty == (head == '0));
      if (push) begin
        assert ((push_source & ~pending) == '0);
        assert (push_record[LOG_VALID_BIT]);
        assert ((count != (LOG_PTR_W + 1)'(LOG_DEPTH)) || i_pop);
      end
    end
  end

endmodule
