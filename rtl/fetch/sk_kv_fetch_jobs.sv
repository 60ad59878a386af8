// KV fetch job tracking and error events

module sk_kv_fetch_jobs
  import sk_pkg::*;
  import sk_kv_fetch_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
           sk_ctx_if.user                    ctx,
    output logic              [CONTEXTS-1:0] present,
    output logic              [ ORDER_W-1:0] order           [CONTEXTS],
    output logic              [CONTEXTS-1:0] gen,
    output logic              [CONTEXTS-1:0] dead,
    output sk_fetch_job_t                    job             [CONTEXTS],
    input  logic                             xlat_fail,
    input  logic              [   CTX_W-1:0] xlat_fail_ctx,
    input  sk_status_e                       xlat_fail_status,
    input  logic              [   PORTS-1:0] bus_fail,
    input  logic              [   CTX_W-1:0] bus_fail_ctx    [   PORTS],
    input  logic              [   PORTS-1:0] bus_fail_gen,
    input  logic              [   PORTS-1:0] format_fail,
    input  logic              [   CTX_W-1:0] format_fail_ctx [   PORTS],
           sk_event_if.source                ev
);

  logic       [CONTEXTS-1:0] valid_seen;
  logic       [CONTEXTS-1:0] rise;
  logic       [CONTEXTS-1:0] latched;
  logic       [CONTEXTS-1:0] kill;
  logic       [CONTEXTS-1:0] failed;
  logic       [CONTEXTS-1:0] event_pending;
  logic       [CONTEXTS-1:0] ev_take;
  sk_status_e                event_status  [CONTEXTS];
  logic       [ ORDER_W-1:0] next_order;
  sk_job_t                   snapshot      [CONTEXTS];

  // Detect new jobs in dispatch order
  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      rise[index] = ctx.ctx[index].valid && !valid_seen[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_seen <= '0;
      latched <= '0;
      kill <= '0;
      gen <= '0;
      next_order <= '0;
    end else begin
      valid_seen <= {ctx.ctx[1].valid, ctx.ctx[0].valid};
      latched <= rise;
      kill <= {ctx.ctx[1].kill, ctx.ctx[0].kill};
      gen <= gen ^ rise;
      next_order <= next_order + ORDER_W'(rise[0]) + ORDER_W'(rise[1]);
    end
  end

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_ctx
    logic [TOKEN_W-1:0] last_token_position;
    logic [        2:0] page_shift;

    // Context 0 goes first when both rise together
    always_ff @(posedge clk) begin
      if (rise[index]) begin
        order[index] <= next_order + ORDER_W'(index == 1 && rise[0]);
        snapshot[index] <= ctx.ctx[index].job;
      end
    end

    // Derive the block range one cycle after the job arrives
    always_comb begin
      case (snapshot[index].page)
        PG_16:   page_shift = 3'd4;
        PG_32:   page_shift = 3'd5;
        default: page_shift = 3'd6;
      endcase
      last_token_position = snapshot[index].token_end - 1'b1;
    end

    always_ff @(posedge clk) begin
      if (latched[index]) begin
        job[index].job <= snapshot[index].job;
        job[index].seq <= snapshot[index].seq_id;
        job[index].layer <= snapshot[index].layer;
        job[index].kv_head <= snapshot[index].kv_head;
        job[index].bt_addr <= snapshot[index].bt_addr;
        job[index].first_block <= BLOCK_W'(snapshot[index].token_start >> page_shift);
        job[index].last_block <= BLOCK_W'(last_token_position >> page_shift);
        job[index].first_token <= TOKEN_INDEX_W'(snapshot[index].token_start &
                                                 ((TOKEN_W'(1) << page_shift) - 1'b1));
        job[index].last_token <= TOKEN_INDEX_W'(last_token_position &
                                                ((TOKEN_W'(1) << page_shift) - 1'b1)) + 1'b1;
        job[index].empty <= snapshot[index].token_start >= snapshot[index].token_end;
        job[index].head_dim <= snapshot[index].head_dim;
        job[index].page <= snapshot[index].page;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        present[index] <= 1'b0;
      end else if (!ctx.ctx[index].valid) begin
        present[index] <= 1'b0;
      end else if (latched[index]) begin
        present[index] <= 1'b1;
      end
    end
  end

  // A context stops issuing once it is killed, failed or released
  assign dead = ~present | kill | failed;

  // Report the first error of each job, one event per cycle
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_fail
    logic       fail_now;
    sk_status_e fail_status;

    always_comb begin
      fail_now = 1'b0;
      fail_status = ST_BUS;
      for (int port = PORTS - 1; port >= 0; port--) begin
        if (bus_fail[port] && bus_fail_ctx[port] == CTX_W'(index) && bus_fail_gen[port] == gen[index]) begin
          fail_now = 1'b1;
          fail_status = ST_BUS;
        end
        if (format_fail[port] && format_fail_ctx[port] == CTX_W'(index)) begin
          fail_now = 1'b1;
          fail_status = ST_FORMAT;
        end
      end
      if (xlat_fail && xlat_fail_ctx == CTX_W'(index)) begin
        fail_now = 1'b1;
        fail_status = xlat_fail_status;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        failed[index] <= 1'b0;
        event_pending[index] <= 1'b0;
      end else if (rise[index]) begin
        failed[index] <= 1'b0;
        event_pending[index] <= 1'b0;
      end else begin
        if (fail_now && !dead[index]) begin
          failed[index] <= 1'b1;
          event_pending[index] <= 1'b1;
          event_status[index] <= fail_status;
        end else if (ev_take[index]) begin
          event_pending[index] <= 1'b0;
        end
      end
    end
  end

  assign ev_take[0] = event_pending[0];
  assign ev_take[1] = event_pending[1] && !event_pending[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.valid <= 1'b0;
    end else begin
      ev.valid <= |event_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (|event_pending) begin
      ev.job <= event_pending[0] ? job[0].job : job[1].job;
      ev.kind <= EV_ERROR;
      ev.status <= event_pending[0] ? event_status[0] : event_status[1];
      ev.data <= '0;
    end
  end

endmodule
