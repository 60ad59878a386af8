// Job table property checker

module sk_queue_table_prop_chk
  import sk_pkg::*;
  import sk_queue_pkg::*;
#(
    // Bound the waits of the neighbours and assume them, for the proof only
    parameter bit FAIR        = 1'b0,
    parameter int EVENT_WAIT  = 16,
    parameter int RECORD_WAIT = JOBS,
    parameter int RECORD_TIME = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        alloc_valid,
    input logic         [        JOB_W-1:0]            alloc_entry,
    input sk_job_kind_e                                alloc_kind,
    input logic                                        alloc_append,
    input logic         [EVENT_SOURCES-1:0]            event_valid,
    input logic         [EVENT_SOURCES-1:0][JOB_W-1:0] event_job,
    input sk_event_e    [EVENT_SOURCES-1:0]            event_kind,
    input logic                                        inval_done_valid,
    input logic         [        JOB_W-1:0]            inval_done_job,
    input logic                                        record_start,
    input logic         [        JOB_W-1:0]            record_start_entry,
    input logic                                        record_done,
    input logic         [        JOB_W-1:0]            record_done_entry,
    input logic                                        free_valid,
    input logic         [        JOB_W-1:0]            free_entry,
    input logic         [         JOBS-1:0]            in_use,
    input logic         [         JOBS-1:0]            complete
);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_DISPATCHED,
    ENTRY_RECORDING
  } entry_state_e;

  // Last cycle a job can hold its entry: events by EVENT_WAIT, record start RECORD_WAIT
  // cycles after the offer, record end RECORD_TIME cycles after the start
  localparam int ResponseBound = EVENT_WAIT + RECORD_WAIT + RECORD_TIME + 1;
  localparam int AgeWidth = $clog2(ResponseBound + 2);

  entry_state_e                          state             [JOBS];
  logic         [JOBS-1:0]               complete_before;
  sk_job_kind_e                          kind              [JOBS];
  logic         [JOBS-1:0]               needs_append;
  logic         [JOBS-1:0]               output_seen;
  logic         [JOBS-1:0]               append_seen;
  logic         [JOBS-1:0]               copy_seen;
  logic         [JOBS-1:0]               inval_seen;
  logic         [JOBS-1:0]               due;
  logic         [JOBS-1:0][AgeWidth-1:0] age;
  logic         [JOBS-1:0][AgeWidth-1:0] wait_age;
  logic         [JOBS-1:0]               late;
  logic         [JOBS-1:0]               late_now;
  logic         [JOBS-1:0]               start_here;
  logic         [JOBS-1:0]               done_here;

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic                                  reset_seen = 1'b0;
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

  // Mirror the events each kind of job waits for
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < JOBS; entry++) begin
      if (alloc_valid && alloc_entry == JOB_W'(entry)) begin
        kind[entry] <= alloc_kind;
        needs_append[entry] <= alloc_append;
        output_seen[entry] <= 1'b0;
        append_seen[entry] <= 1'b0;
        copy_seen[entry] <= 1'b0;
        inval_seen[entry] <= 1'b0;
      end else begin
        if (inval_done_valid && inval_done_job == JOB_W'(entry)) begin
          inval_seen[entry] <= 1'b1;
        end
        for (int source = 0; source < EVENT_SOURCES; source++) begin
          if (event_valid[source] && event_job[source] == JOB_W'(entry)) begin
            case (event_kind[source])
              EV_OUTPUT_DONE: output_seen[entry] <= 1'b1;
              EV_APPEND_DONE: append_seen[entry] <= 1'b1;
              EV_COPY_DONE:   copy_seen[entry] <= 1'b1;
              EV_INVAL_DONE:  inval_seen[entry] <= 1'b1;
              default:        ;
            endcase
          end
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < JOBS; entry++) begin
      case (kind[entry])
        KIND_ATTENTION: begin
          due[entry] = output_seen[entry] && (!needs_append[entry] || append_seen[entry]);
        end
        KIND_COMMAND: due[entry] = copy_seen[entry];
        KIND_INVALIDATE: due[entry] = inval_seen[entry];
        default: due[entry] = 1'b1;
      endcase
    end
  end

  // Count the age of each job and the wait in its current step, and mark a job whose
  // neighbours took longer than their bound
  always_comb begin
    for (int entry = 0; entry < JOBS; entry++) begin
      start_here[entry] = record_start && record_start_entry == JOB_W'(entry);
      done_here[entry] = record_done && record_done_entry == JOB_W'(entry);
      late_now[entry] = late[entry] ||
          (state[entry] == ENTRY_DISPATCHED && !due[entry] && int'(age[entry]) >= EVENT_WAIT) ||
          (state[entry] == ENTRY_DISPATCHED && complete[entry] && !start_here[entry] &&
           int'(wait_age[entry]) >= RECORD_WAIT) ||
          (state[entry] == ENTRY_RECORDING && !done_here[entry] &&
           int'(wait_age[entry]) >= RECORD_TIME);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late <= '0;
      age <= '0;
      wait_age <= '0;
    end else begin
      for (int entry = 0; entry < JOBS; entry++) begin
        if (alloc_valid && alloc_entry == JOB_W'(entry)) begin
          age[entry] <= '0;
          wait_age[entry] <= '0;
          late[entry] <= 1'b0;
        end else if (state[entry] != ENTRY_FREE) begin
          late[entry] <= late_now[entry];
          if (int'(age[entry]) <= ResponseBound) begin
            age[entry] <= age[entry] + 1'b1;
          end
          if (start_here[entry] || (state[entry] == ENTRY_DISPATCHED && !complete[entry])) begin
            wait_age[entry] <= '0;
          end else if (int'(wait_age[entry]) <= ResponseBound) begin
            wait_age[entry] <= wait_age[entry] + 1'b1;
          end
        end
      end
    end
  end

  // Take only error events from the Q store, the last source, as the table filters them by context
  assume_table_store_errors_only :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !event_valid[EVENT_SOURCES-1] || event_kind[EVENT_SOURCES-1] == EV_ERROR);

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

    // Offer the completion exactly when the events of its kind have arrived
    assert_table_complete_due :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        state[entry] != ENTRY_DISPATCHED || complete[entry] == due[entry]);

    // Free every job within the bound unless a neighbour was late
    assert_table_bounded_response :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        state[entry] == ENTRY_FREE || int'(age[entry]) <= ResponseBound || late_now[entry]);

    if (FAIR) begin : g_fair
      assume_table_neighbours_fair :
      assume property (@(posedge clk) disable iff (!rst_n || !reset_seen) !late_now[entry]);
    end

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
