// Score tile banks with reads kept out of reset, for the mutant proof

module sbuf_read_top
  import sk_pkg::*;
#(
    parameter  int ROWS_PAR   = 8,
    localparam int ExpLanes   = ROWS_PAR / 2,
    localparam int ChunkWidth = $clog2(TILE_TOKENS / ExpLanes),
    localparam int LaneWidth  = $clog2(ROWS_PAR),
    localparam int GroupWidth = $clog2(MAX_ROWS / ROWS_PAR)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       write_valid,
    input  logic                       write_buffer,
    input  logic [     GroupWidth-1:0] write_group,
    input  logic [   TILE_TOKEN_W-1:0] write_token,
    input  logic [ROWS_PAR*FP32_W-1:0] write_data,
    input  logic                       read_valid,
    input  logic                       read_buffer,
    input  logic [     GroupWidth-1:0] read_group,
    input  logic [      LaneWidth-1:0] read_lane,
    input  logic [     ChunkWidth-1:0] read_chunk,
    output logic [ExpLanes*FP32_W-1:0] read_data
);

  // Keep reads out of reset, as the softmax does, because a read issued in reset is answered
  sk_softmax_sbuf #(
      .ROWS_PAR(ROWS_PAR)
  ) u_sbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_valid (write_valid),
      .write_buffer(write_buffer),
      .write_group (write_group),
      .write_token (write_token),
      .write_data  (write_data),
      .read_valid  (read_valid && rst_n),
      .read_buffer (read_buffer),
      .read_group  (read_group),
      .read_lane   (read_lane),
      .read_chunk  (read_chunk),
      .read_data   (read_data)
  );

endmodule
