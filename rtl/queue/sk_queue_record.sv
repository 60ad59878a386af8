// Completion record writer

module sk_queue_record
  import sk_pkg::*;
  import sk_queue_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  sk_cring_cfg_t                       cring,
    input  logic             [        JOBS-1:0] complete,
    input  sk_queue_result_t [        JOBS-1:0] result,
    output logic                                record_start,
    output logic             [       JOB_W-1:0] record_start_entry,
    output logic                                record_done,
    output logic             [       JOB_W-1:0] record_done_entry,
    output logic             [RING_INDEX_W-1:0] cring_tail,
    output logic                                record_written,
    output logic                                job_failed,
    output logic             [       TAG_W-1:0] fail_tag,
    output logic             [RING_INDEX_W-1:0] fail_index,
    output sk_status_e                          fail_status,
    output logic             [     QUEUE_W-1:0] fail_queue,
    output sk_status_e                          lost_status,
    output logic                                record_lost,
    output logic             [RING_INDEX_W-1:0] lost_slot,
           sk_wr_if.client                      record_wr
);

  localparam int HalfBytes = STRB_W / 2;
  localparam int HalfBits = DATA_W / 2;
  localparam int OrderWidth = $clog2(JOBS + 1);

  logic             [RING_INDEX_W-1:0] index_mask;
  logic             [RING_INDEX_W-1:0] issue_tail;
  logic             [      ADDR_W-1:0] record_addr;
  logic                                ring_full;
  logic                                writer_free;
  logic             [        JOBS-1:0] unused_grant;
  logic             [       JOB_W-1:0] pick;
  sk_queue_result_t                    picked;
  sk_record_t                          record;
  logic                                unused_order_ready;
  logic                                order_valid;
  logic             [       JOB_W-1:0] order_entry;
  logic             [  OrderWidth-1:0] unused_order_count;
  sk_status_e                          finished_status;
  logic                                finished_failed;

  assign index_mask = RING_INDEX_W'((17'd1 << cring.size_log2) - 1'b1);
  assign ring_full = ((issue_tail + 1'b1) & index_mask) == (cring.head & index_mask);
  assign writer_free = !record_wr.aw_valid && !record_wr.w_valid;
  assign record_start = writer_free && !ring_full && |complete;
  assign record_start_entry = pick;

  // Completed entries take turns
  sk_rr_arb #(
      .N(JOBS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (complete),
      .advance    (record_start),
      .grant      (unused_grant),
      .grant_index(pick)
  );

  // Record of the picked entry
  assign picked = result[pick];

  always_comb begin
    record = '0;
    record.tag = picked.tag;
    record.status = picked.status;
    record.queue_number = picked.queue_number;
    record.ring_index = picked.ring_index;
    record.cycles = picked.cycles;
    record.result_format = picked.result_format;
    record.k_lines = picked.k_lines;
    record.v_lines = picked.v_lines;
    record.masked_rows = picked.masked_rows;
  end

  // Address of the next record, ready before the writer is free again
  always_ff @(posedge clk) begin
    record_addr <= cring.base + ADDR_W'({issue_tail, 5'd0});
  end

  // One beat, the record in the half its address selects
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_wr.aw_valid <= 1'b0;
      record_wr.w_valid <= 1'b0;
      issue_tail <= '0;
    end else begin
      if (record_wr.aw_ready) begin
        record_wr.aw_valid <= 1'b0;
      end
      if (record_wr.w_ready) begin
        record_wr.w_valid <= 1'b0;
      end
      if (record_start) begin
        record_wr.aw_valid <= 1'b1;
        record_wr.w_valid <= 1'b1;
        issue_tail <= (issue_tail + 1'b1) & index_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_start) begin
      record_wr.aw_addr <= {record_addr[ADDR_W-1:LINE_SHIFT], LINE_SHIFT'(0)};
      record_wr.w_data <= record_addr[LINE_SHIFT-1] ? {record, HalfBits'(0)} : {HalfBits'(0), record};
      record_wr.w_strb <= record_addr[LINE_SHIFT-1] ? {{HalfBytes{1'b1}}, {HalfBytes{1'b0}}}
                                                    : {{HalfBytes{1'b0}}, {HalfBytes{1'b1}}};
    end
  end

  assign record_wr.aw_beats = BEATS_W'(1);
  assign record_wr.w_last   = 1'b1;

  // Entries waiting for their B response, in issue order
  sk_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_start),
      .in_ready (unused_order_ready),
      .in_data  (pick),
      .out_valid(order_valid),
      .out_ready(record_wr.b_valid),
      .out_data (order_entry),
      .count    (unused_order_count)
  );

  assign record_done = record_wr.b_valid && order_valid;
  assign record_done_entry = order_entry;
  assign finished_status = result[order_entry].status;
  assign finished_failed = finished_status != ST_SUCCESS || record_wr.b_error;

  // Tail and interrupt events at the B response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cring_tail <= '0;
      record_written <= 1'b0;
      job_failed <= 1'b0;
      record_lost <= 1'b0;
    end else begin
      record_written <= record_done;
      job_failed <= record_done && finished_failed;
      record_lost <= record_done && record_wr.b_error;
      if (record_done) begin
        cring_tail <= (cring_tail + 1'b1) & index_mask;
      end
    end
  end

  // Report a record lost on the bus as such, with its own status beside it
  always_ff @(posedge clk) begin
    if (record_done) begin
      fail_tag <= result[order_entry].tag;
      fail_index <= result[order_entry].ring_index;
      fail_queue <= result[order_entry].queue_number;
      fail_status <= record_wr.b_error ? ST_RECORD_LOST : finished_status;
      lost_status <= record_wr.b_error ? finished_status : ST_SUCCESS;
    end
  end

  // Slot of a lost record, the tail before its advance
  always_ff @(posedge clk) begin
    if (record_done && record_wr.b_error) begin
      lost_slot <= cring_tail;
    end
  end

endmodule
