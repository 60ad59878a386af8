// RAM-backed FIFO

module sk_fifo_ram #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 256,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count
);

  // Three output slots cover the one-cycle read latency without using out_ready to issue reads
  localparam int StageDepth = 3;
  localparam int PointerWidth = $clog2(DEPTH);
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(DEPTH - 1);

  if (DEPTH < 2) begin : g_depth_check
    $error("sk_fifo_ram DEPTH must be at least 2");
  end

  logic                    full;
  logic                    push;
  logic                    pop;
  logic [  CountWidth-1:0] count_next;
  logic [  CountWidth-1:0] ram_count;
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic                    bypass;
  logic                    ram_write;
  logic                    ram_read;
  logic                    read_pending;
  logic [       WIDTH-1:0] ram_read_data;
  logic                    stage_load;
  logic [       WIDTH-1:0] stage_input;
  logic [  StageDepth-1:0] stage_valid;
  logic [  StageDepth-1:0] stage_shifted;
  logic [  StageDepth-1:0] load_slot;
  logic [       WIDTH-1:0] stage_data    [StageDepth];

  // Refuse input during reset
  assign in_ready = rst_n && (!full || pop);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_valid = stage_valid[0];
  assign out_data = stage_data[0];

  // Steer input past an empty RAM
  assign bypass = push && (ram_count == '0) && !read_pending && !stage_valid[StageDepth-1];
  assign ram_write = push && !bypass;
  assign ram_read = (ram_count != '0) && (read_pending ? !stage_valid[StageDepth-2] :
                                                         !stage_valid[StageDepth-1]);

  // Count entries
  always_comb begin
    count_next = count;
    if (push && !pop) begin
      count_next = count + 1'b1;
    end else if (pop && !push) begin
      count_next = count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      full <= 1'b0;
      ram_count <= '0;
      write_pointer <= '0;
      read_pointer <= '0;
      read_pending <= 1'b0;
    end else begin
      count <= count_next;
      full <= count_next == CountWidth'(DEPTH);
      read_pending <= ram_read;
      if (ram_write && !ram_read) begin
        ram_count <= ram_count + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count <= ram_count - 1'b1;
      end
      if (ram_write) begin
        write_pointer <= (write_pointer == LastSlot) ? '0 : write_pointer + 1'b1;
      end
      if (ram_read) begin
        read_pointer <= (read_pointer == LastSlot) ? '0 : read_pointer + 1'b1;
      end
    end
  end

  // Store entries in RAM
  sk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk          (clk),
      .write_enable (ram_write),
      .write_address(write_pointer),
      .write_data   (in_data),
      .read_enable  (ram_read),
      .read_address (read_pointer),
      .read_data    (ram_read_data)
  );

  // Shift output stage toward slot 0
  assign stage_load = bypass || read_pending;
  assign stage_input = read_pending ? ram_read_data : in_data;
  assign stage_shifted = pop ? (stage_valid >> 1) : stage_valid;
  assign load_slot = stage_load ? (stage_shifted ^ {stage_shifted[StageDepth-2:0], 1'b1}) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= stage_shifted | load_slot;
    end
  end

  for (genvar slot = 0; slot < StageDepth; slot++) begin : g_stage
    if (slot < StageDepth - 1) begin : g_shift
      always_ff @(posedge clk) begin
        if (load_slot[slot]) begin
          stage_data[slot] <= stage_input;
        end else if (pop) begin
          stage_data[slot] <= stage_data[slot+1];
        end
      end
    end else begin : g_last
      always_ff @(posedge clk) begin
        if (load_slot[slot]) begin
          stage_data[slot] <= stage_input;
        end
      end
    end
  end

endmodule
