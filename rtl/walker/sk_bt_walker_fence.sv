// Block-table walker epoch and invalidation fence

module sk_bt_walker_fence
  import sk_pkg::*;
  import sk_bt_walker_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           sk_inval_if.sink                 inval,
    input  logic            [PENDING_W+1:0] handed_over,
    input  logic            [  CLIENTS-1:0] release_valid,
    input  logic            [  EPOCH_W-1:0] release_epoch[CLIENTS],
    output logic            [  EPOCH_W-1:0] epoch,
    output logic                            apply,
    output logic                            apply_all,
    output logic            [    SEQ_W-1:0] apply_seq,
    output logic                            fence_done,
    output logic            [         31:0] fence_cycles
);

  localparam int Epochs = 1 << EPOCH_W;

  logic                   busy;
  logic                   waiting;
  logic                   request_taken;
  logic                   drained;
  logic [    EPOCH_W-1:0] old_epoch;
  logic [      JOB_W-1:0] job;
  logic [           31:0] cycles;
  logic [USE_COUNT_W-1:0] in_use        [Epochs];

  // Take one invalidation at a time
  assign request_taken = inval.req_valid && inval.req_ready;
  assign drained = waiting && in_use[old_epoch] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval.req_ready <= 1'b0;
      busy <= 1'b0;
      apply <= 1'b0;
      waiting <= 1'b0;
    end else begin
      inval.req_ready <= !(busy && !drained) && !request_taken;
      apply <= request_taken;
      if (request_taken) begin
        busy <= 1'b1;
      end else if (drained) begin
        busy <= 1'b0;
      end
      if (apply) begin
        waiting <= 1'b1;
      end else if (drained) begin
        waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_taken) begin
      apply_all <= inval.req_all;
      apply_seq <= inval.req_seq;
      job <= inval.req_job;
    end
  end

  // Flip the epoch where the invalidation takes effect
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (apply) begin
      epoch <= epoch + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (apply) begin
      old_epoch <= epoch;
    end
  end

  // Count translations in use per epoch
  for (genvar index = 0; index < Epochs; index++) begin : g_count
    logic [USE_COUNT_W-1:0] added;
    logic [USE_COUNT_W-1:0] removed;

    always_comb begin
      added   = (epoch == EPOCH_W'(index)) ? USE_COUNT_W'(handed_over) : '0;
      removed = '0;
      for (int client = 0; client < CLIENTS; client++) begin
        if (release_valid[client] && release_epoch[client] == EPOCH_W'(index)) begin
          removed = removed + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_use[index] <= '0;
      end else begin
        in_use[index] <= in_use[index] + added - removed;
      end
    end
  end

  // Measure fence latency from request to completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (request_taken) begin
      cycles <= 32'd1;
    end else if (busy && cycles != '1) begin
      cycles <= cycles + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval.done_valid <= 1'b0;
      fence_done <= 1'b0;
      fence_cycles <= '0;
    end else begin
      inval.done_valid <= drained;
      fence_done <= drained;
      if (drained) begin
        fence_cycles <= (cycles == '1) ? cycles : cycles + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drained) begin
      inval.done_job <= job;
    end
  end

endmodule
