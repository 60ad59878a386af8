// Queue manager port checker

module sk_queue_mgr_chk
  import sk_pkg::*;
  import sk_queue_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   desc_req_valid,
    input logic                                   desc_req_ready,
    input logic    [       ADDR_W-1:0]            desc_req_addr,
    input logic    [      BEATS_W-1:0]            desc_req_beats,
    input logic                                   desc_rsp_valid,
    input logic                                   desc_rsp_last,
    input logic                                   dispatch_valid,
    input logic                                   dispatch_ready,
    input logic    [        CTX_W-1:0]            dispatch_ctx,
    input sk_job_t                                dispatch_job,
    input logic                                   cmd_valid,
    input logic                                   cmd_ready,
    input logic    [        JOB_W-1:0]            cmd_job,
    input logic                                   inval_req_valid,
    input logic                                   inval_req_ready,
    input logic    [        JOB_W-1:0]            inval_req_job,
    input logic                                   inval_done_valid,
    input logic    [        JOB_W-1:0]            inval_done_job,
    input logic                                   aw_valid,
    input logic                                   aw_ready,
    input logic    [       ADDR_W-1:0]            aw_addr,
    input logic    [      BEATS_W-1:0]            aw_beats,
    input logic                                   w_valid,
    input logic                                   w_ready,
    input logic    [       DATA_W-1:0]            w_data,
    input logic    [       STRB_W-1:0]            w_strb,
    input logic                                   w_last,
    input logic    [EVENT_SOURCES-1:0]            event_valid,
    input logic    [EVENT_SOURCES-1:0][JOB_W-1:0] event_job,
    input logic    [         JOBS-1:0]            in_use,
    input logic                                   idle
);

  localparam int HalfBytes = STRB_W / 2;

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

  // Offers are held until taken
  sk_handshake_chk #(
      .WIDTH(ADDR_W + BEATS_W)
  ) u_desc_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(desc_req_valid),
      .ready(desc_req_ready),
      .data ({desc_req_addr, desc_req_beats})
  );

  sk_handshake_chk #(
      .WIDTH(CTX_W + $bits(sk_job_t))
  ) u_dispatch_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dispatch_valid),
      .ready(dispatch_ready),
      .data ({dispatch_ctx, dispatch_job})
  );

  sk_handshake_chk #(
      .WIDTH(JOB_W)
  ) u_cmd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_valid),
      .ready(cmd_ready),
      .data (cmd_job)
  );

  sk_handshake_chk #(
      .WIDTH(JOB_W)
  ) u_inval_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(inval_req_valid),
      .ready(inval_req_ready),
      .data (inval_req_job)
  );

  sk_handshake_chk #(
      .WIDTH(ADDR_W + BEATS_W)
  ) u_aw_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(aw_valid),
      .ready(aw_ready),
      .data ({aw_addr, aw_beats})
  );

  sk_handshake_chk #(
      .WIDTH(DATA_W + STRB_W + 1)
  ) u_w_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(w_valid),
      .ready(w_ready),
      .data ({w_data, w_strb, w_last})
  );

  // Descriptor reads are single aligned beats
  assert_desc_single_beat :
  assert property (desc_req_valid |-> desc_req_beats == BEATS_W'(1)
                   && desc_req_addr[LINE_SHIFT-1:0] == '0)
  else $error("descriptor read is not one aligned beat");

  assert_desc_single_response :
  assert property (desc_rsp_valid |-> desc_rsp_last)
  else $error("descriptor response longer than one beat");

  // Records are one beat with one 32-byte half enabled
  assert_record_beat :
  assert property (aw_valid |-> aw_beats == BEATS_W'(1) && aw_addr[LINE_SHIFT-1:0] == '0)
  else $error("record write is not one aligned beat");

  assert_record_strobe :
  assert property (w_valid |-> w_last && (w_strb == {{HalfBytes{1'b0}}, {HalfBytes{1'b1}}}
                                          || w_strb == {{HalfBytes{1'b1}}, {HalfBytes{1'b0}}}))
  else $error("record strobe is not one half of the beat");

  // Every job named on a port holds a table entry
  assert_dispatch_entry :
  assert property (dispatch_valid |-> in_use[dispatch_job.job])
  else $error("dispatch of a job without a table entry");

  assert_cmd_entry :
  assert property (cmd_valid |-> in_use[cmd_job])
  else $error("command of a job without a table entry");

  assert_inval_entry :
  assert property (inval_req_valid |-> in_use[inval_req_job])
  else $error("invalidation of a job without a table entry");

  assert_inval_done_entry :
  assert property (inval_done_valid |-> in_use[inval_done_job])
  else $error("invalidation done for a free table entry");

  for (genvar source = 0; source < EVENT_SOURCES; source++) begin : g_event
    assert_event_entry :
    assert property (event_valid[source] |-> in_use[event_job[source]])
    else $error("event from source %0d for a free table entry", source);
  end

  // Idle means nothing is in the table
  assert_idle_empty :
  assert property (idle |-> $past(in_use) == '0)
  else $error("idle with a table entry in use");

endmodule
