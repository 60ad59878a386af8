// Forward buffer of one plane

module sk_append_copy_fwd
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic            [    CONTEXTS-1:0] ready,
    input  logic                               fill_enable,
    input  logic            [       CTX_W-1:0] fill_ctx,
    input  logic            [TILE_TOKEN_W-1:0] fill_row,
    // Slices at and above MAX_HEAD_DIM/32 never occur, so small builds ignore the top bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [     SLICE_W-1:0] fill_slice,
    input  logic            [      DATA_W-1:0] fill_data,
    input  logic                               copy_request,
    input  logic            [       CTX_W-1:0] copy_ctx,
    input  logic            [TILE_TOKEN_W-1:0] copy_row,
    input  logic            [     SLICE_W-1:0] copy_slice,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               copy_grant,
    output logic            [      DATA_W-1:0] copy_data,
           sk_fwd_if.buffer                    fwd
);

  localparam int SliceBits = $clog2(MAX_HEAD_DIM / SLICE_DIMS);
  localparam int Depth = TILE_TOKENS * (MAX_HEAD_DIM / SLICE_DIMS);

  logic [DATA_W-1:0] ram_read_data[CONTEXTS];
  logic [ CTX_W-1:0] reader_ctx;
  logic [ CTX_W-1:0] copier_ctx;

  // Give the fill priority, then the decoder, then the page writer
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic                     fill_here;
    logic                     read_here;
    logic                     copy_here;
    logic [$clog2(Depth)-1:0] address;

    assign fill_here = fill_enable && fill_ctx == CTX_W'(c);
    assign read_here = fwd.rd_enable && fwd.rd_ctx == CTX_W'(c);
    assign copy_here = copy_request && copy_ctx == CTX_W'(c);

    always_comb begin
      if (fill_here) begin
        address = {fill_row, fill_slice[SliceBits-1:0]};
      end else if (read_here) begin
        address = {fwd.rd_row, fwd.rd_slice[SliceBits-1:0]};
      end else begin
        address = {copy_row, copy_slice[SliceBits-1:0]};
      end
    end

    sk_ram_sp #(
        .DEPTH(Depth),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk         (clk),
        .enable      (fill_here || read_here || copy_here),
        .write_enable(fill_here),
        .address     (address),
        .write_data  (fill_data),
        .read_data   (ram_read_data[c])
    );
  end

  assign copy_grant = copy_request && !(fill_enable && fill_ctx == copy_ctx) &&
      !(fwd.rd_enable && fwd.rd_ctx == copy_ctx);

  // Each RAM holds its read data, so the requester's context selects it a cycle later.
  always_ff @(posedge clk) begin
    if (fwd.rd_enable) begin
      reader_ctx <= fwd.rd_ctx;
    end
    if (copy_grant) begin
      copier_ctx <= copy_ctx;
    end
  end

  assign fwd.rd_data = ram_read_data[reader_ctx];
  assign copy_data   = ram_read_data[copier_ctx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd.ready <= '0;
    end else begin
      fwd.ready <= ready;
    end
  end

endmodule
