// One-read one-write RAM wrapper

module sk_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] write_address,
    input  logic [       WIDTH-1:0] write_data,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_address,
    output logic [       WIDTH-1:0] read_data
);

  localparam int FlopLimitBits = 4096;
  localparam int ShapeCount = 3;
  localparam int ShapeDepth[ShapeCount] = '{128, 64, 32};
  localparam int ShapeWidth[ShapeCount] = '{64, 64, 46};

  // Macro outlines from the platform LEFs, in nanometres
  localparam int ShapeWidthNm[ShapeCount] = '{8360, 8360, 6080};
  localparam int ShapeHeightNm[ShapeCount] = '{33600, 28000, 16800};
  localparam int HaloNm = 2000;
  localparam longint MacroChargeNm2 = 250_000_000;

  // Pick the shape with the least charged area, then the fewest macros
  // Every macro is charged with its outline, the halo that layout keeps around
  // it and a fixed 250 um2 for pins, power hook-up and bank select. Without the
  // fixed charge a 32 x 512 buffer would be spread over 19 macros of 64 x 28.
  function automatic int pick_shape();
    longint best_area;
    int     best_count;
    int     best;
    int     slices;
    int     banks;
    int     macros;
    int     outline_width;
    int     outline_height;
    longint area;
    best_area = -1;
    best_count = 0;
    best = 0;
    for (int shape = 0; shape < ShapeCount; shape++) begin
      slices = (WIDTH + ShapeWidth[shape] - 1) / ShapeWidth[shape];
      banks = (DEPTH + ShapeDepth[shape] - 1) / ShapeDepth[shape];
      macros = slices * banks;
      outline_width = ShapeWidthNm[shape] + 2 * HaloNm;
      outline_height = ShapeHeightNm[shape] + 2 * HaloNm;
      area = longint'(macros) * (longint'(outline_width) * longint'(outline_height) + MacroChargeNm2);
      if (best_area < 0 || area < best_area || (area == best_area && macros < best_count)) begin
        best_area = area;
        best_count = macros;
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int Shape = pick_shape();
  localparam int MacroDepth = ShapeDepth[Shape];
  localparam int MacroWidth = ShapeWidth[Shape];
  localparam int MacroAddressWidth = $clog2(MacroDepth);
  localparam int Slices = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int DataCopies = Slices * MacroWidth / WIDTH + 1;
  localparam int Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

  // A read of the address written in the same cycle returns the old data, in both
  // implementations. Users that need the new data must bypass it themselves.
  if (DEPTH * WIDTH <= FlopLimitBits) begin : g_flops
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        storage[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= storage[read_address];
      end
    end
  end else begin : g_macros
    logic [MacroAddressWidth-1:0] macro_write_address;
    logic [MacroAddressWidth-1:0] macro_read_address;
    logic [        BankWidth-1:0] write_bank;
    logic [        BankWidth-1:0] read_bank;
    logic [        BankWidth-1:0] last_read_bank;
    logic                         read_fresh;
    logic [            WIDTH-1:0] read_hold;
    logic [            WIDTH-1:0] read_selected;
    logic [Slices*MacroWidth-1:0] padded_write_data;
    // Padding bits of the last slice are written with copies of data bits and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Slices*MacroWidth-1:0] bank_read_data      [Banks];
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the addresses into bank and row
    if (Banks > 1) begin : g_banked
      assign write_bank = write_address[AddressWidth-1-:BankWidth];
      assign read_bank = read_address[AddressWidth-1-:BankWidth];
      assign macro_write_address = write_address[MacroAddressWidth-1:0];
      assign macro_read_address = read_address[MacroAddressWidth-1:0];
    end else begin : g_single
      assign write_bank = '0;
      assign read_bank  = '0;
      // Fill the unused row bits with copies of the address on both ports
      // Constant row bits would need tie cells at the macro pins, which layout
      // cannot place inside the macro halo.
      localparam int AddressCopies = (MacroAddressWidth + AddressWidth - 1) / AddressWidth;
      assign macro_write_address = MacroAddressWidth'({AddressCopies{write_address}});
      assign macro_read_address  = MacroAddressWidth'({AddressCopies{read_address}});
    end

    // Pad the last slice with copies of the data rather than with constants
    assign padded_write_data = (Slices * MacroWidth)'({DataCopies{write_data}});

    // Place macro array
    for (genvar bank_index = 0; bank_index < Banks; bank_index++) begin : g_bank
      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        sk_ram_1r1w_macro #(
            .DEPTH(MacroDepth),
            .WIDTH(MacroWidth)
        ) u_macro (
            .clk          (clk),
            .write_enable (write_enable && (write_bank == BankWidth'(bank_index))),
            .write_address(macro_write_address),
            .write_data   (padded_write_data[slice*MacroWidth+:MacroWidth]),
            .read_enable  (read_enable && (read_bank == BankWidth'(bank_index))),
            .read_address (macro_read_address),
            .read_data    (bank_read_data[bank_index][slice*MacroWidth+:MacroWidth])
        );
      end
    end

    // Hold read data because the macro output is undefined after a cycle without a read.
    // The select needs no reset because it is reloaded every cycle.
    always_ff @(posedge clk) begin
      read_fresh <= read_enable;
      if (read_enable) begin
        last_read_bank <= read_bank;
      end
      if (read_fresh) begin
        read_hold <= read_selected;
      end
    end

    assign read_selected = bank_read_data[last_read_bank][WIDTH-1:0];
    assign read_data = read_fresh ? read_selected : read_hold;
  end

endmodule
