// Compress output FIFO with two writes per cycle

module sk_compress_out_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 6,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [           1:0] push_count,
    input  logic [     WIDTH-1:0] push_first,
    input  logic [     WIDTH-1:0] push_second,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count
);

  localparam int PointerWidth = $clog2(DEPTH);

  if (DEPTH < 3) begin : g_depth_check
    $error("sk_compress_out_fifo DEPTH must be at least 3");
  end

  logic [       WIDTH-1:0] storage        [DEPTH];
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] second_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic                    pop;
  logic [  CountWidth-1:0] count_next;

  // Step a pointer around the ring
  function automatic logic [PointerWidth-1:0] advance(logic [PointerWidth-1:0] pointer,
                                                      logic [1:0] amount);
    logic [PointerWidth:0] sum;
    sum = (PointerWidth + 1)'(pointer) + (PointerWidth + 1)'(amount);
    if (sum >= (PointerWidth + 1)'(DEPTH)) begin
      sum = sum - (PointerWidth + 1)'(DEPTH);
    end
    return PointerWidth'(sum);
  endfunction

  assign pop = out_valid && out_ready;
  assign out_data = storage[read_pointer];
  assign second_pointer = advance(write_pointer, 2'd1);
  assign count_next = count + CountWidth'(push_count) - CountWidth'(pop);

  // Update pointers and flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      out_valid <= 1'b0;
      write_pointer <= '0;
      read_pointer <= '0;
    end else begin
      count <= count_next;
      out_valid <= count_next != '0;
      write_pointer <= advance(write_pointer, push_count);
      read_pointer <= advance(read_pointer, {1'b0, pop});
    end
  end

  // Write storage
  always_ff @(posedge clk) begin
    if (push_count != '0) begin
      storage[write_pointer] <= push_first;
    end
    if (push_count == 2'd2) begin
      storage[second_pointer] <= push_second;
    end
  end

endmodule
