// Flop FIFO

module sk_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count
);

  localparam int PointerWidth = $clog2(DEPTH);
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(DEPTH - 1);

  if (DEPTH < 2) begin : g_depth_check
    $error("sk_fifo DEPTH must be at least 2");
  end

  logic [       WIDTH-1:0] storage       [DEPTH];
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic                    full;
  logic                    push;
  logic                    pop;
  logic [  CountWidth-1:0] count_next;

  // Accept while full if a pop frees a slot in the same cycle, and never during reset
  assign in_ready = rst_n && (!full || out_ready);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_data = storage[read_pointer];

  // Count entries
  always_comb begin
    count_next = count;
    if (push && !pop) begin
      count_next = count + 1'b1;
    end else if (pop && !push) begin
      count_next = count - 1'b1;
    end
  end

  // Update pointers and flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      full <= 1'b0;
      out_valid <= 1'b0;
      write_pointer <= '0;
      read_pointer <= '0;
    end else begin
      count <= count_next;
      full <= count_next == CountWidth'(DEPTH);
      out_valid <= count_next != '0;
      if (push) begin
        write_pointer <= (write_pointer == LastSlot) ? '0 : write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= (read_pointer == LastSlot) ? '0 : read_pointer + 1'b1;
      end
    end
  end

  // Write storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= in_data;
    end
  end

endmodule
