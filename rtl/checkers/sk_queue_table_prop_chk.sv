// Job table property checker

module sk_queue_table_prop_chk
  import sk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             alloc_valid,
    input logic [JOB_W-1:0] alloc_entry,
    input logic             record_start,
    input logic [JOB_W-1:0] record_start_entry,
    input logic             record_done,
    input logic [JOB_W-1:0] record_done_entry,
    input logic             free_valid,
    input logic [JOB_W-1:0] free_entry,
    input logic [ JOBS-1:0] in_use,
    input logic [ JOBS-1:0] complete
);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_DISPATCHED,
    ENTRY_RECORDING
  } entry_state_e;

  entry_state_e            state             [JOBS];
  logic         [JOBS-1:0] complete_before;

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic                    reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Follow each entry from dispatch through its completion record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '{default: ENTRY_FREE};
      complete_before <= '0;
    end else begin
      for (int entry = 0; entry < JOBS; entry++) begin
        if (alloc_valid && alloc_entry == JOB_W'(entry)) begin
          state[entry] <= ENTRY_DISPATCHED;
        end else if (record_start && record_start_entry == JOB_W'(entry)) begin
          state[entry] <= ENTRY_RECORDING;
        end else if (record_done && record_done_entry == JOB_W'(entry)) begin
          state[entry] <= ENTRY_FREE;
        end
      end
      complete_before <= complete & ~({JOBS{record_start}} & (JOBS'(1) << record_start_entry));
    end
  end

  // Dispatch into free entries, record only completed jobs, finish only started records
  assume_table_alloc_free :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !alloc_valid || state[alloc_entry] == ENTRY_FREE);

  assume_table_record_complete :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !record_start || complete[record_start_entry]);

  assume_table_record_done_started :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !record_done || state[record_done_entry] == ENTRY_RECORDING);

  for (genvar entry = 0; entry < JOBS; entry++) begin : g_entry
    assert_table_in_use :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        in_use[entry] == (state[entry] != ENTRY_FREE));

    // Offer one completion per dispatch, and keep it until its record starts
    assert_table_complete_once :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !complete[entry] || state[entry] == ENTRY_DISPATCHED);

    assert_table_complete_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !complete_before[entry] || complete[entry]);
  end

  assert_table_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !free_valid || !in_use[free_entry]);

  assert_table_free_found :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_valid || in_use == '1);

endmodule
