// Two-port RAM cut for proofs

// The read data is left undriven, so the proof takes it as a free input every cycle.
module sk_ram_1r1w #(
    parameter  int DEPTH        = 64,
    parameter  int WIDTH        = 64,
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
endmodule
