// Compressed stream beat FIFO

module sk_comp_word_fifo #(
    parameter int WIDTH = 512,
    parameter int DEPTH = 8,
    parameter int VIEW = 4,
    localparam int CountWidth = $clog2(DEPTH + 1),
    localparam int PopWidth = $clog2(VIEW + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    output logic                             in_ready,
    input  logic [     WIDTH-1:0]            in_data,
    output logic [      VIEW-1:0][WIDTH-1:0] view,
    output logic [CountWidth-1:0]            count,
    input  logic [  PopWidth-1:0]            pop
);

  localparam int PointerWidth = $clog2(DEPTH);

  if (DEPTH < VIEW || (1 << PointerWidth) != DEPTH) begin : g_depth_check
    $error("sk_comp_word_fifo DEPTH must be a power of two and at least VIEW");
  end

  logic [       WIDTH-1:0] storage       [DEPTH];
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic                    push;
  logic [  CountWidth-1:0] count_next;

  assign push = in_valid && in_ready;
  assign count_next = count + CountWidth'(push) - CountWidth'(pop);

  // Show the oldest beats
  for (genvar index = 0; index < VIEW; index++) begin : g_view
    assign view[index] = storage[read_pointer+PointerWidth'(index)];
  end

  // Update pointers and space
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      in_ready <= 1'b0;
      write_pointer <= '0;
      read_pointer <= '0;
    end else begin
      count <= count_next;
      in_ready <= count_next < CountWidth'(DEPTH);
      write_pointer <= write_pointer + PointerWidth'(push);
      read_pointer <= read_pointer + PointerWidth'(pop);
    end
  end

  // Write storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= in_data;
    end
  end

endmodule
