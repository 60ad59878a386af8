// Softmax score tile banks

module sk_softmax_sbuf
  import sk_pkg::*;
#(
    parameter  int ROWS_PAR   = 8,
    localparam int ExpLanes   = (ROWS_PAR > 1) ? ROWS_PAR / 2 : 1,
    localparam int Chunks     = TILE_TOKENS / ExpLanes,
    localparam int ChunkWidth = $clog2(Chunks),
    localparam int LaneWidth  = (ROWS_PAR > 1) ? $clog2(ROWS_PAR) : 1,
    localparam int GroupWidth = (MAX_ROWS / ROWS_PAR > 1) ? $clog2(MAX_ROWS / ROWS_PAR) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Score beat, one token of a row group
    input  logic                       write_valid,
    input  logic                       write_buffer,
    input  logic [     GroupWidth-1:0] write_group,
    input  logic [   TILE_TOKEN_W-1:0] write_token,
    input  logic [ROWS_PAR*FP32_W-1:0] write_data,
    // Chunk of one row, tokens chunk * ExpLanes and up
    input  logic                       read_valid,
    input  logic                       read_buffer,
    input  logic [     GroupWidth-1:0] read_group,
    input  logic [      LaneWidth-1:0] read_lane,
    input  logic [     ChunkWidth-1:0] read_chunk,
    // Sigma per exp lane, three cycles after the read
    output logic [ExpLanes*FP32_W-1:0] read_data
);

  // Row i of token t sits in bank (i + t) mod ROWS_PAR, so a beat writes every
  // bank once and a chunk of one row reads distinct banks.
  localparam int Depth = 2 * (MAX_ROWS / ROWS_PAR) * TILE_TOKENS;
  localparam int AddressWidth = 1 + GroupWidth + TILE_TOKEN_W;
  localparam int RotateWidth = (ROWS_PAR > 1) ? $clog2(ROWS_PAR) : 1;
  localparam int ExpWidth = (ExpLanes > 1) ? $clog2(ExpLanes) : 1;
  localparam logic [RotateWidth-1:0] RotateMask = RotateWidth'(ROWS_PAR - 1);

  logic [RotateWidth-1:0] write_rotate;
  logic [RotateWidth-1:0] read_rotate;
  logic [RotateWidth-1:0] bank_rotate;
  logic [RotateWidth-1:0] data_rotate;
  logic bank_valid;
  logic data_valid;
  logic [FP32_W-1:0] bank_data[ROWS_PAR];

  assign write_rotate = RotateWidth'(write_token) & RotateMask;
  assign read_rotate = (RotateWidth'(read_lane) + RotateWidth'(read_chunk * ExpLanes)) & RotateMask;

  for (genvar bank = 0; bank < ROWS_PAR; bank++) begin : g_bank
    logic [ RotateWidth-1:0] write_lane;
    logic [ RotateWidth-1:0] read_offset;
    logic                    read_here;
    logic [TILE_TOKEN_W-1:0] read_token;
    logic                    bank_read;
    logic [AddressWidth-1:0] bank_address;

    assign write_lane = (RotateWidth'(bank) - write_rotate) & RotateMask;
    assign read_offset = (RotateWidth'(bank) - read_rotate) & RotateMask;
    assign read_here = read_valid && 32'(read_offset) < ExpLanes;
    assign read_token = TILE_TOKEN_W'(read_chunk * ExpLanes) +
        TILE_TOKEN_W'(read_offset[ExpWidth-1:0] & ExpWidth'(ExpLanes - 1));

    // Register the read address per bank
    // The issue select is late and would otherwise fan out to the address
    // pins of every bank in the same cycle. The address loads in every cycle
    // because the enable is decided just as late.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_read <= 1'b0;
      end else begin
        bank_read <= read_here;
      end
    end

    always_ff @(posedge clk) begin
      bank_address <= AddressWidth'({read_buffer, read_group, read_token});
    end

    sk_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(FP32_W)
    ) u_bank (
        .clk          (clk),
        .write_enable (write_valid),
        .write_address(AddressWidth'({write_buffer, write_group, write_token})),
        .write_data   (write_data[32'(write_lane)*FP32_W+:FP32_W]),
        .read_enable  (bank_read),
        .read_address (bank_address),
        .read_data    (bank_data[bank])
    );
  end

  // Follow the read with its rotation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_valid <= 1'b0;
    end else begin
      bank_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    bank_rotate <= read_rotate;
  end

  // Undo the rotation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= bank_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_valid) begin
      data_rotate <= bank_rotate;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      for (int lane = 0; lane < ExpLanes; lane++) begin
        read_data[lane*FP32_W+:FP32_W] <= bank_data[(data_rotate+RotateWidth'(lane))&RotateMask];
      end
    end
  end

endmodule
