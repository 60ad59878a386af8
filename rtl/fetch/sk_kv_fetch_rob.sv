// KV fetch reorder buffer of one port

module sk_kv_fetch_rob
  import sk_pkg::*;
  import sk_kv_fetch_pkg::*;
#(
    parameter  int MAX_BURSTS  = 8,
    localparam int RegionWidth = (MAX_BURSTS > 1) ? $clog2(MAX_BURSTS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            push_valid,
    output logic                            push_ready,
    input  sk_rob_item_t                    push_item,
    input  logic         [XLAT_INDEX_W-1:0] burst_entry,
    input  logic                            burst_take,
    output logic                            region_free,
    output logic         [ RegionWidth-1:0] region,
    input  logic                            r_valid,
    input  logic         [ RegionWidth-1:0] r_region,
    input  logic         [      DATA_W-1:0] r_data,
    input  logic                            r_error,
    input  logic         [    CONTEXTS-1:0] gen,
    input  logic         [    CONTEXTS-1:0] dead,
    output logic         [TRANSLATIONS-1:0] outstanding [TAKES],
    output logic                            bus_fail,
    output logic         [       CTX_W-1:0] bus_fail_ctx,
    output logic                            bus_fail_gen,
    output logic                            beat_valid,
    input  logic                            beat_ready,
    output logic         [      DATA_W-1:0] beat_data,
    output sk_plane_t                       beat_plane,
    output logic                            beat_sop,
    output logic                            beat_eop,
    output logic                            beat_job_end
);

  localparam int BankDepth = MAX_BURSTS * MAX_BURST_BEATS / 2;
  localparam int BankAddressWidth = $clog2(BankDepth);
  localparam int ItemWidth = $bits(sk_rob_item_t);
  localparam int ItemDepth = MAX_BURSTS + 2;
  localparam int BeatMetaWidth = $bits(sk_plane_t) + 3;
  localparam int OutWidth = DATA_W + BeatMetaWidth;
  localparam int OutDepth = 4;
  localparam logic [RegionWidth-1:0] LastRegion = RegionWidth'(MAX_BURSTS - 1);

  typedef struct packed {
    sk_plane_t plane;
    logic      sop;
    logic      eop;
    logic      job_end;
  } beat_meta_t;

  // Regions
  logic         [            BEATS_W-1:0] region_beats  [MAX_BURSTS];
  logic         [            BEATS_W-1:0] region_arrived[MAX_BURSTS];
  logic         [       XLAT_INDEX_W-1:0] region_entry  [MAX_BURSTS];
  logic         [         MAX_BURSTS-1:0] region_take;
  logic         [         MAX_BURSTS-1:0] region_flight;
  logic         [              CTX_W-1:0] region_ctx    [MAX_BURSTS];
  logic         [         MAX_BURSTS-1:0] region_gen;
  logic         [        RegionWidth-1:0] drain_region;
  logic         [          RegionWidth:0] used_regions;
  logic                                   allocate;
  logic                                   region_done;

  // Drain order
  logic                                   item_valid;
  sk_rob_item_t                           item;
  logic                                   item_pop;
  logic         [            BEATS_W-1:0] drain_beat;
  logic                                   item_dead;
  logic                                   beat_arrived;
  logic                                   drain_last;
  logic                                   drain_read;
  logic                                   drain_skip;
  logic                                   drain_mark;
  logic                                   credit;

  // Arrival
  logic         [        RegionWidth-1:0] write_region;
  logic         [            BEATS_W-2:0] write_beat;
  logic                                   write_bank;

  // Banks and output
  logic         [                    1:0] bank_enable;
  logic         [                    1:0] bank_write;
  logic         [   BankAddressWidth-1:0] bank_address  [         2];
  logic         [             DATA_W-1:0] bank_data     [         2];
  logic                                   pending_valid;
  logic                                   pending_bank;
  beat_meta_t                             pending_meta;
  logic                                   out_push;
  logic         [           OutWidth-1:0] out_in_data;
  logic                                   out_valid;
  logic                                   out_pop;
  logic         [           OutWidth-1:0] out_data;
  logic         [ $clog2(OutDepth+1)-1:0] out_count;
  // The drain reserves output space before it reads and the issuer waits for push_ready,
  // so these flow-control outputs carry nothing new
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   out_ready;
  logic         [$clog2(ItemDepth+1)-1:0] item_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [           OutWidth-1:0] slice_data;
  beat_meta_t                             slice_meta;

  // Allocate regions at issue and free them in issue order
  assign allocate = push_valid && !push_item.job_end;
  assign region_free = used_regions != (RegionWidth + 1)'(MAX_BURSTS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region <= '0;
      drain_region <= '0;
      used_regions <= '0;
    end else begin
      if (allocate) begin
        region <= (region == LastRegion) ? '0 : region + 1'b1;
      end
      if (region_done) begin
        drain_region <= (drain_region == LastRegion) ? '0 : drain_region + 1'b1;
      end
      used_regions <= used_regions + (RegionWidth + 1)'(allocate) - (RegionWidth + 1)'(region_done);
    end
  end

  // Beats of one burst arrive in order, so a count places them and finds the last one
  assign write_region = r_region;
  assign write_beat   = region_arrived[write_region][BEATS_W-2:0];
  assign write_bank   = write_beat[0];

  for (genvar index = 0; index < MAX_BURSTS; index++) begin : g_region
    logic allocating;
    logic arriving;

    assign allocating = allocate && region == RegionWidth'(index);
    assign arriving   = r_valid && write_region == RegionWidth'(index);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        region_flight[index]  <= 1'b0;
        region_arrived[index] <= '0;
      end else if (allocating) begin
        region_flight[index]  <= 1'b1;
        region_arrived[index] <= '0;
      end else if (arriving) begin
        region_arrived[index] <= region_arrived[index] + 1'b1;
        if (region_arrived[index] == region_beats[index] - 1'b1) begin
          region_flight[index] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (allocating) begin
        region_beats[index] <= push_item.beats;
        region_entry[index] <= burst_entry;
        region_take[index]  <= burst_take;
        region_ctx[index]   <= push_item.plane.ctx;
        region_gen[index]   <= push_item.gen;
      end
    end
  end

  // Flag translations still reading through this port, by slot and take
  always_comb begin
    outstanding = '{default: '0};
    for (int index = 0; index < MAX_BURSTS; index++) begin
      if (region_flight[index]) begin
        outstanding[region_take[index]][region_entry[index]] = 1'b1;
      end
    end
  end

  // Fail the job that issued a burst with an error beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_fail <= 1'b0;
    end else begin
      bus_fail <= r_valid && r_error;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      bus_fail_ctx <= region_ctx[write_region];
      bus_fail_gen <= region_gen[write_region];
    end
  end

  // Keep bursts and job ends in drain order
  sk_fifo #(
      .WIDTH(ItemWidth),
      .DEPTH(ItemDepth)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_item),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data (item),
      .count    (item_count)
  );

  // Drain one beat per cycle. A beat being written wins its bank, because RREADY never
  // drops and the write cannot wait
  assign item_dead = dead[item.plane.ctx] || gen[item.plane.ctx] != item.gen;
  assign beat_arrived = region_arrived[drain_region] > drain_beat;
  assign drain_last = drain_beat == item.beats - 1'b1;
  assign credit = 32'(out_count) + 32'(pending_valid) < OutDepth - 1;
  assign drain_mark = item_valid && item.job_end && credit;
  assign drain_skip = item_valid && !item.job_end && item_dead && beat_arrived;
  assign drain_read = item_valid && !item.job_end && !item_dead && beat_arrived && credit &&
      !(r_valid && write_bank == drain_beat[0]);
  assign region_done = (drain_skip || drain_read) && drain_last;
  assign item_pop = drain_mark || region_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_beat <= '0;
    end else if (region_done) begin
      drain_beat <= '0;
    end else if (drain_skip || drain_read) begin
      drain_beat <= drain_beat + 1'b1;
    end
  end

  // Split the buffer into two single-port banks by beat parity
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_comb begin
      bank_write[bank] = r_valid && write_bank == 1'(bank);
      bank_enable[bank] = bank_write[bank] || (drain_read && drain_beat[0] == 1'(bank));
      bank_address[bank] = bank_write[bank] ?
          BankAddressWidth'({write_region, write_beat[BEATS_W-2:1]}) :
          BankAddressWidth'({drain_region, drain_beat[BEATS_W-2:1]});
    end

    sk_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(DATA_W)
    ) u_bank (
        .clk         (clk),
        .enable      (bank_enable[bank]),
        .write_enable(bank_write[bank]),
        .address     (bank_address[bank]),
        .write_data  (r_data),
        .read_data   (bank_data[bank])
    );
  end

  // Join read data with its tags one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else begin
      pending_valid <= drain_read || drain_mark;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_read || drain_mark) begin
      pending_bank <= drain_beat[0];
      pending_meta.plane <= item.plane;
      pending_meta.sop <= item.sop && drain_beat == '0 && !item.job_end;
      pending_meta.eop <= item.eop && drain_last && !item.job_end;
      pending_meta.job_end <= item.job_end;
    end
  end

  assign out_push = pending_valid;
  assign out_in_data = {pending_meta.job_end ? '0 : bank_data[pending_bank], pending_meta};

  sk_fifo #(
      .WIDTH(OutWidth),
      .DEPTH(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (out_in_data),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_data),
      .count    (out_count)
  );

  sk_reg_slice #(
      .WIDTH(OutWidth)
  ) u_beat_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (out_pop),
      .in_data  (out_data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (slice_data)
  );

  assign slice_meta = slice_data[BeatMetaWidth-1:0];
  assign beat_data = slice_data[OutWidth-1:BeatMetaWidth];
  assign beat_plane = slice_meta.plane;
  assign beat_sop = slice_meta.sop;
  assign beat_eop = slice_meta.eop;
  assign beat_job_end = slice_meta.job_end;

endmodule
