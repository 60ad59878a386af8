// Value array V tile buffer with transpose

module sk_value_vbuf
  import sk_pkg::*;
#(
    parameter  int MAX_HEAD_DIM = 256,
    parameter  int COPIES       = 8,
    localparam int MaxSlices    = MAX_HEAD_DIM / SLICE_DIMS,
    localparam int SliceWidth   = $clog2(MaxSlices),
    localparam int PairWidth    = $clog2(SLICE_DIMS / 2)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Token slice write
    input  logic                    write_enable,
    input  logic                    write_buffer,
    input  logic [TILE_TOKEN_W-1:0] write_token,
    input  logic [  SliceWidth-1:0] write_slice,
    input  logic [      DATA_W-1:0] write_data,
    // Two dims of all 16 tokens, two cycles after the read
    input  logic                    read_enable,
    input  logic                    read_buffer,
    input  logic [  SliceWidth-1:0] read_slice,
    input  logic [   PairWidth-1:0] read_pair,
    output logic [      DATA_W-1:0] read_data   [COPIES]
);

  localparam int PairBits = 2 * BF16_W;
  localparam int AddressWidth = 1 + SliceWidth + PairWidth;

  // Store pairs in transposing banks
  // Pair j of token t is kept in bank (t + j) mod 16 at address (slice, j), so
  // a beat writes every bank once and a read of pair j hits every bank at one
  // address.
  logic [PairBits-1:0] bank_data[TILE_TOKENS];
  logic [PairWidth-1:0] data_rotate;

  for (genvar bank = 0; bank < TILE_TOKENS; bank++) begin : g_bank
    logic [PairWidth-1:0] write_pair;

    assign write_pair = PairWidth'(bank) - PairWidth'(write_token);

    sk_ram_1r1w #(
        .DEPTH(2 * MaxSlices * TILE_TOKENS),
        .WIDTH(PairBits)
    ) u_bank (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(AddressWidth'({write_buffer, write_slice, write_pair})),
        .write_data   (write_data[32'(write_pair)*PairBits+:PairBits]),
        .read_enable  (read_enable),
        .read_address (AddressWidth'({read_buffer, read_slice, read_pair})),
        .read_data    (bank_data[bank])
    );
  end

  // Flag the read per copy
  // Each copy of the flag enables one copy of the data, 512 flops at most.
  // Every copy is a register of its own, so that Yosys keeps it.
  logic [COPIES-1:0] read_done;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_done
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_done[copy] <= 1'b0;
      end else begin
        read_done[copy] <= read_enable;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      data_rotate <= read_pair;
    end
  end

  // Rotate into token order
  // The rotated pair is registered once per row of the array, so that each
  // copy drives the multipliers of one row only. The keep attribute stops
  // Yosys from merging the equal copies into one register.
  logic [DATA_W-1:0] rotated;

  always_comb begin
    for (int token = 0; token < TILE_TOKENS; token++) begin
      rotated[token*PairBits+:PairBits] = bank_data[PairWidth'(token)+data_rotate];
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (read_done[copy]) begin
        read_data[copy] <= rotated;
      end
    end
  end

endmodule
