// Job table checker

module sk_queue_table_chk
  import sk_pkg::*;
  import sk_queue_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       alloc_valid,
    input logic             [   JOB_W-1:0]            alloc_entry,
    input logic                                       record_start,
    input logic             [   JOB_W-1:0]            record_start_entry,
    input logic                                       record_done,
    input logic             [   JOB_W-1:0]            record_done_entry,
    input logic             [    JOBS-1:0]            in_use,
    input logic             [    JOBS-1:0]            complete,
    input logic             [    JOBS-1:0]            writing,
    input sk_job_kind_e     [    JOBS-1:0]            kind,
    input logic             [    JOBS-1:0][CTX_W-1:0] ctx,
    input logic             [    JOBS-1:0]            ctx_held,
    input sk_queue_result_t [    JOBS-1:0]            result,
    input logic             [CONTEXTS-1:0]            kill
);

  default clocking @(posedge clk);
  endclocking

  // Judge nothing across a reset
  logic past_valid;

  sk_reset_chk u_reset_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(past_valid)
  );

  default disable iff (!rst_n || !$sampled(
      past_valid
  ));

  // Entry life cycle
  assert_alloc_free :
  assert property (alloc_valid |-> !in_use[alloc_entry])
  else $error("allocation into an entry in use");

  assert_start_complete :
  assert property (record_start |-> complete[record_start_entry])
  else $error("record started for an incomplete entry");

  assert_done_writing :
  assert property (record_done |-> in_use[record_done_entry] && writing[record_done_entry])
  else $error("record response for an entry without a record in flight");

  for (genvar entry = 0; entry < JOBS; entry++) begin : g_entry
    // A failed status is never cleared
    assert_status_sticky :
    assert property (in_use[entry] && result[entry].status != ST_SUCCESS
                     && !(alloc_valid && alloc_entry == JOB_W'(entry))
                     |=> !in_use[entry] || result[entry].status == $past(
        result[entry].status
    ))
    else $error("job status changed after its first error");

    assert_status_kept_while_writing :
    assert property (writing[entry] || (record_start && record_start_entry == JOB_W'(entry))
                     |=> !in_use[entry] || result[entry].status == $past(
        result[entry].status
    ))
    else $error("job status changed while its record was in flight");

    assert_writing_in_use :
    assert property (writing[entry] |-> in_use[entry])
    else $error("record in flight for a free entry");
  end

  // At most one job holds a context, and only a held context is killed
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic [JOBS-1:0] holders;
    logic            held_before;

    always_comb begin
      for (int entry = 0; entry < JOBS; entry++) begin
        holders[entry] = in_use[entry] && ctx_held[entry] && kind[entry] == KIND_ATTENTION
                      && ctx[entry] == CTX_W'(c);
      end
    end

    assert_one_holder :
    assert property ($onehot0(holders))
    else $error("context %0d held by two jobs", c);

    // The kill flag is registered, so it follows the holders of the cycle before
    always_ff @(posedge clk) begin
      held_before <= holders != '0;
    end

    assert_kill_held :
    assert property (kill[c] |-> held_before)
    else $error("kill for context %0d without a holding job", c);
  end

endmodule
