// Valid and data delay line

module sk_delay #(
    parameter int WIDTH  = 8,
    parameter int STAGES = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  if (STAGES == 0) begin : g_wire
    logic unused_clock;

    assign unused_clock = clk ^ rst_n;
    assign out_valid = in_valid;
    assign out_data = in_data;
  end else begin : g_pipe
    logic             valid_pipe[STAGES];
    logic [WIDTH-1:0] data_pipe [STAGES];

    // Load first stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_pipe[0] <= 1'b0;
      end else begin
        valid_pipe[0] <= in_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid) begin
        data_pipe[0] <= in_data;
      end
    end

    // Shift later stages
    for (genvar stage = 1; stage < STAGES; stage++) begin : g_stage
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          valid_pipe[stage] <= 1'b0;
        end else begin
          valid_pipe[stage] <= valid_pipe[stage-1];
        end
      end

      always_ff @(posedge clk) begin
        if (valid_pipe[stage-1]) begin
          data_pipe[stage] <= data_pipe[stage-1];
        end
      end
    end

    assign out_valid = valid_pipe[STAGES-1];
    assign out_data  = data_pipe[STAGES-1];
  end

endmodule
