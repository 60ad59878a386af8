// Job table

module sk_queue_table
  import sk_pkg::*;
  import sk_queue_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            alloc_valid,
    input  logic             [        JOB_W-1:0]            alloc_entry,
    input  sk_queue_alloc_t                                 alloc,
    input  logic             [EVENT_SOURCES-1:0]            event_valid,
    input  logic             [EVENT_SOURCES-1:0][JOB_W-1:0] event_job,
    input  sk_event_e        [EVENT_SOURCES-1:0]            event_kind,
    input  sk_status_e       [EVENT_SOURCES-1:0]            event_status,
    input  logic             [EVENT_SOURCES-1:0][     63:0] event_data,
    input  logic                                            inval_done_valid,
    input  logic             [        JOB_W-1:0]            inval_done_job,
    input  logic             [       QUEUES-1:0]            abort_request,
    input  logic                                            record_start,
    input  logic             [        JOB_W-1:0]            record_start_entry,
    input  logic                                            record_done,
    input  logic             [        JOB_W-1:0]            record_done_entry,
    output logic                                            free_valid,
    output logic             [        JOB_W-1:0]            free_entry,
    output logic             [         JOBS-1:0]            in_use,
    output logic             [         JOBS-1:0]            complete,
    output logic             [         JOBS-1:0][KEY_W-1:0] entry_key,
    output logic             [         JOBS-1:0]            append_pending,
    output logic             [       QUEUES-1:0]            queue_busy,
    output logic             [       QUEUES-1:0]            queue_aborting,
    output sk_queue_result_t [         JOBS-1:0]            result,
    output logic             [     CONTEXTS-1:0]            kill,
    output logic             [         JOBS-1:0]            job_kill
);

  localparam logic [31:0] CyclesMax = '1;
  localparam logic [31:0] CyclesStart = 32'd2;
  localparam int StoreSource = EVENT_SOURCES - 1;

  logic         [    JOBS-1:0]            writing;
  sk_job_kind_e [    JOBS-1:0]            kind;
  logic         [    JOBS-1:0]            abort_mark;
  logic         [    JOBS-1:0]            needs_append;
  logic         [    JOBS-1:0]            append_done;
  logic         [    JOBS-1:0]            output_done;
  logic         [    JOBS-1:0]            copy_done;
  logic         [    JOBS-1:0]            inval_done;
  logic         [    JOBS-1:0][CTX_W-1:0] ctx;
  logic         [    JOBS-1:0]            ctx_held;
  logic         [    JOBS-1:0]            kill_mark;
  logic         [CONTEXTS-1:0]            kill_next;

  // Lowest free entry
  always_comb begin
    free_valid = 1'b0;
    free_entry = '0;
    for (int entry = JOBS - 1; entry >= 0; entry--) begin
      if (!in_use[entry]) begin
        free_valid = 1'b1;
        free_entry = JOB_W'(entry);
      end
    end
  end

  // Entry views
  always_comb begin
    queue_busy = '0;
    queue_aborting = '0;
    kill_next = '0;
    for (int entry = 0; entry < JOBS; entry++) begin
      unique case (kind[entry])
        KIND_ATTENTION: begin
          complete[entry] = output_done[entry] && (!needs_append[entry] || append_done[entry]);
        end
        KIND_COMMAND: complete[entry] = copy_done[entry];
        KIND_INVALIDATE: complete[entry] = inval_done[entry];
        default: complete[entry] = 1'b1;
      endcase
      complete[entry] = complete[entry] && in_use[entry] && !writing[entry];
      append_pending[entry] = in_use[entry] && kind[entry] == KIND_ATTENTION
                           && needs_append[entry] && !append_done[entry];
      if (in_use[entry]) begin
        queue_busy[result[entry].queue_number] = 1'b1;
        if (abort_mark[entry]) begin
          queue_aborting[result[entry].queue_number] = 1'b1;
        end
        if (kind[entry] == KIND_ATTENTION && ctx_held[entry] && kill_mark[entry]) begin
          kill_next[ctx[entry]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill <= '0;
    end else begin
      kill <= kill_next;
    end
  end

  // Mark killed attention jobs by id, also after their context is released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_kill <= '0;
    end else begin
      for (int entry = 0; entry < JOBS; entry++) begin
        job_kill[entry] <= in_use[entry] && kind[entry] == KIND_ATTENTION && kill_mark[entry];
      end
    end
  end

  // Entry state
  for (genvar entry = 0; entry < JOBS; entry++) begin : g_entry
    logic                           allocated;
    logic                           starting;
    logic                           hit_inval;
    logic                           running;
    sk_status_e                     status_next;
    logic                           error_seen;
    logic                           store_matches;
    logic       [EVENT_SOURCES-1:0] event_here;

    assign allocated = alloc_valid && alloc_entry == JOB_W'(entry);
    assign starting = record_start && record_start_entry == JOB_W'(entry);
    assign hit_inval = inval_done_valid && inval_done_job == JOB_W'(entry);
    assign running = in_use[entry] && !complete[entry] && !writing[entry];

    // Select the events of this entry
    // A query read error of a job with an empty range can return after its record, when the
    // entry may hold another job. Take it from the store, the last source, only for an attention
    // job of the context it names, because that context takes no new job until its load ends.
    assign store_matches = kind[entry] == KIND_ATTENTION && ctx[entry] == CTX_W'(event_data[StoreSource]);

    always_comb begin
      for (int source = 0; source < EVENT_SOURCES; source++) begin
        event_here[source] = event_valid[source] && event_job[source] == JOB_W'(entry);
      end
      event_here[StoreSource] = event_here[StoreSource] && store_matches;
    end

    // First error status wins, earlier sources first within a cycle
    always_comb begin
      status_next = result[entry].status;
      error_seen  = 1'b0;
      for (int source = 0; source < EVENT_SOURCES; source++) begin
        if (event_here[source] && event_status[source] != ST_SUCCESS) begin
          error_seen = 1'b1;
          if (status_next == ST_SUCCESS) begin
            status_next = event_status[source];
          end
        end
      end
      if (running && kind[entry] == KIND_ATTENTION
          && abort_request[result[entry].queue_number]) begin
        error_seen = 1'b1;
        if (status_next == ST_SUCCESS) begin
          status_next = ST_ABORTED;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_use[entry]   <= 1'b0;
        writing[entry]  <= 1'b0;
        ctx_held[entry] <= 1'b0;
      end else begin
        if (starting) begin
          writing[entry] <= 1'b1;
        end
        if (record_done && record_done_entry == JOB_W'(entry)) begin
          in_use[entry]   <= 1'b0;
          writing[entry]  <= 1'b0;
          ctx_held[entry] <= 1'b0;
        end

        // A new job in the same context means this one was released
        if (alloc_valid && alloc.kind == KIND_ATTENTION && alloc.ctx == ctx[entry]) begin
          ctx_held[entry] <= 1'b0;
        end
        for (int source = 0; source < EVENT_SOURCES; source++) begin
          if (event_here[source] && event_kind[source] == EV_OUTPUT_DONE) begin
            ctx_held[entry] <= 1'b0;
          end
        end

        if (allocated) begin
          in_use[entry]   <= 1'b1;
          writing[entry]  <= 1'b0;
          ctx_held[entry] <= alloc.kind == KIND_ATTENTION;
        end
      end
    end

    // Completion flags
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        kind[entry] <= KIND_REJECT;
        abort_mark[entry] <= 1'b0;
        needs_append[entry] <= 1'b0;
        kill_mark[entry] <= 1'b0;
        append_done[entry] <= 1'b0;
        output_done[entry] <= 1'b0;
        copy_done[entry] <= 1'b0;
        inval_done[entry] <= 1'b0;
      end else if (allocated) begin
        kind[entry] <= alloc.kind;
        abort_mark[entry] <= alloc.abort_mark;
        needs_append[entry] <= alloc.append;
        kill_mark[entry] <= 1'b0;
        append_done[entry] <= 1'b0;
        output_done[entry] <= 1'b0;
        copy_done[entry] <= 1'b0;
        inval_done[entry] <= 1'b0;
      end else begin
        if (error_seen) begin
          kill_mark[entry] <= 1'b1;
        end
        if (running && kind[entry] == KIND_ATTENTION
          && abort_request[result[entry].queue_number]) begin
          abort_mark[entry] <= 1'b1;
        end
        if (hit_inval) begin
          inval_done[entry] <= 1'b1;
        end
        for (int source = 0; source < EVENT_SOURCES; source++) begin
          if (event_here[source]) begin
            case (event_kind[source])
              EV_APPEND_DONE: append_done[entry] <= 1'b1;
              EV_OUTPUT_DONE: output_done[entry] <= 1'b1;
              EV_COPY_DONE: copy_done[entry] <= 1'b1;
              EV_INVAL_DONE: inval_done[entry] <= 1'b1;
              default: ;
            endcase
          end
        end
      end
    end

    // Record fields
    always_ff @(posedge clk) begin
      if (allocated) begin
        ctx[entry] <= alloc.ctx;
        entry_key[entry] <= alloc.key;
        result[entry].queue_number <= alloc.queue_number;
        result[entry].ring_index <= alloc.ring_index;
        result[entry].tag <= alloc.tag;
        result[entry].status <= alloc.status;
        result[entry].masked_rows <= '0;
        result[entry].result_format <= FMT_BF16;
        result[entry].k_lines <= '0;
        result[entry].v_lines <= '0;
        // Count from the grant, so the value at record selection reaches its AW a cycle later
        result[entry].cycles <= CyclesStart;
      end else begin
        // Hold the status of a record in flight, because its response reports it again
        if (!writing[entry] && !starting) begin
          result[entry].status <= status_next;
        end
        if (result[entry].cycles != CyclesMax) begin
          result[entry].cycles <= result[entry].cycles + 1'b1;
        end
        for (int source = 0; source < EVENT_SOURCES; source++) begin
          if (event_here[source]) begin
            if (event_kind[source] == EV_OUTPUT_DONE) begin
              result[entry].masked_rows <= event_data[source];
            end
            if (event_kind[source] == EV_COPY_DONE) begin
              result[entry].result_format <= sk_format_e'(event_data[source][1:0]);
              result[entry].k_lines <= event_data[source][15:4];
              result[entry].v_lines <= event_data[source][27:16];
            end
          end
        end
      end
    end
  end

endmodule
