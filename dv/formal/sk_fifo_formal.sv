// FIFO proof harness

module sk_fifo_formal #(
    parameter  int WIDTH      = 3,
    parameter  int DEPTH      = 3,
    parameter  bit RAM        = 1'b0,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             track_select,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  logic                  in_ready;
  logic                  out_valid;
  logic [     WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  // Start in reset
  /* verilator lint_off PROCASSINIT */
  logic                  first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Pick the flop or the RAM FIFO
  if (RAM) begin : g_ram
    sk_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else begin : g_flop
    sk_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  sk_fifo_prop_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_prop_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .track_select(track_select),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_data     (in_data),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_data    (out_data),
      .count       (count)
  );

endmodule
