// Output read observer for the mutant proof

module qo_read_observer #(
    parameter int WIDTH = 64,
    parameter int SELECT_WIDTH = 3
) (
    input logic                    clk,
    input logic                    read_enable,
    input logic [SELECT_WIDTH-1:0] read_select,
    input logic [       WIDTH-1:0] read_data
);

  logic requested;
  logic answered;

  always_ff @(posedge clk) begin
    requested <= read_enable;
    answered  <= requested;
  end

  // Keep the select, a select that follows a request, and the word in the cycle it is due
  // as matched points, because they are the invariant of the proof
  (* keep *) logic [SELECT_WIDTH-2:0] select_fields;
  (* keep *) logic select_valid;
  (* keep *) logic [WIDTH-1:0] due_data;
  assign select_fields = read_select[SELECT_WIDTH-2:0];
  assign select_valid = read_select[SELECT_WIDTH-1] && requested;
  assign due_data = answered ? read_data : '0;

endmodule

bind sk_qo_store_o qo_read_observer #(
    .WIDTH       (WordWidth),
    .SELECT_WIDTH($bits(read_sel_t))
) u_observer (
    .clk        (clk),
    .read_enable(o.rd_enable),
    .read_select(user_read),
    .read_data  (o.rd_data)
);
