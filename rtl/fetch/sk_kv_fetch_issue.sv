// KV fetch burst issue for one plane

module sk_kv_fetch_issue
  import sk_pkg::*;
  import sk_kv_fetch_pkg::*;
#(
    parameter int PLANE = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic           [        ADDR_W-1:0] kv_base,
    input  logic           [               5:0] frame_shift,
    input  logic           [      CONTEXTS-1:0] present,
    input  logic           [       ORDER_W-1:0] order          [    CONTEXTS],
    input  logic           [      CONTEXTS-1:0] gen,
    input  logic           [      CONTEXTS-1:0] dead,
    input  sk_fetch_job_t                       job            [    CONTEXTS],
    input  sk_fetch_slot_t                      slot           [TRANSLATIONS],
    input  sk_bte_t                             entry          [TRANSLATIONS],
    input  logic           [  TRANSLATIONS-1:0] usable,
    input  logic           [  TRANSLATIONS-1:0] take,
    input  logic           [  TRANSLATIONS-1:0] alive,
    input  logic           [XLAT_POINTER_W-1:0] tail,
    output logic                                use_valid,
    output logic           [  XLAT_INDEX_W-1:0] use_index,
    output logic                                finish_valid,
    output logic           [  XLAT_INDEX_W-1:0] finish_index,
    output logic                                format_fail,
    output logic           [         CTX_W-1:0] format_fail_ctx,
    input  logic                                region_free,
    input  logic                                push_ready,
    output logic                                push_valid,
    output sk_rob_item_t                        push_item,
    output logic           [  XLAT_INDEX_W-1:0] burst_entry,
    output logic                                burst_take,
    output logic                                ar_valid,
    output logic           [        ADDR_W-1:0] ar_addr,
    output logic           [               7:0] ar_len,
    input  logic                                ar_taken
);

  typedef enum logic [2:0] {
    ISSUE_SEEK,
    ISSUE_CHECK,
    ISSUE_SHIFT,
    ISSUE_BASE,
    ISSUE_ADDRESS,
    ISSUE_BURST,
    ISSUE_MARK
  } issue_state_e;

  localparam int Lines = 64;

  issue_state_e                      phase;
  logic         [       ORDER_W-1:0] next_order;
  logic         [         CTX_W-1:0] job_ctx;
  logic         [XLAT_POINTER_W-1:0] pointer;
  logic         [  XLAT_INDEX_W-1:0] index;
  logic                              found;
  logic         [         CTX_W-1:0] found_ctx;
  logic                              available;
  logic                              belongs;
  logic                              stopped;
  logic                              sweep;
  logic                              current;
  logic                              matching;
  logic         [       LINES_W-1:0] entry_lines;

  // Plane being issued
  logic         [       BLOCK_W-1:0] plane_block;
  logic                              plane_last;
  logic         [ TOKEN_INDEX_W-1:0] token_lo;
  logic         [ TOKEN_INDEX_W-1:0] token_hi;
  sk_format_e                        plane_format;
  logic         [        PAGE_W-1:0] plane_page;
  logic                              plane_take;
  logic         [       LINES_W-1:0] plane_lines;
  logic         [               3:0] dim_shift;
  logic         [               2:0] beat_shift;
  logic         [ PLANE_BEATS_W-1:0] first_beat;
  logic         [ PLANE_BEATS_W-1:0] plane_beats;
  logic         [        ADDR_W-1:0] shifted_page;
  logic         [        ADDR_W-1:0] plane_offset;
  logic         [        ADDR_W-1:0] frame;
  logic         [        ADDR_W-1:0] address;
  logic         [ PLANE_BEATS_W-1:0] remaining;
  logic         [ PLANE_BEATS_W-1:0] done_beats;
  logic                              opened;
  logic         [       BEATS_W-1:0] boundary;
  logic         [       BEATS_W-1:0] burst_beats;
  logic                              burst_last;
  logic                              burst_go;

  assign index = pointer[XLAT_INDEX_W-1:0];
  assign available = pointer != tail;
  assign belongs = slot[index].ctx == job_ctx && slot[index].gen == gen[job_ctx];
  assign stopped = dead[job_ctx] || !alive[index];

  // Skip the slots a dead job leaves before its job end. The generation bit of a context
  // repeats every second job, so a later job of the context would take them for its own.
  assign sweep = dead[job_ctx] && available && slot[index].ctx == job_ctx;

  // Find the next job in dispatch order
  always_comb begin
    found = 1'b0;
    found_ctx = '0;
    for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
      if (present[context_index] && order[context_index] == next_order) begin
        found = 1'b1;
        found_ctx = CTX_W'(context_index);
      end
    end
  end

  // Derive beat geometry from head dimension and entry format
  always_comb begin
    case (job[job_ctx].head_dim)
      HD_64:   dim_shift = 4'd6;
      HD_128:  dim_shift = 4'd7;
      default: dim_shift = 4'd8;
    endcase
    beat_shift = 3'((plane_format == FMT_FP8) ? dim_shift - 4'd6 : dim_shift - 4'd5);
  end

  // Issue only with the translation the address was built from, and only while its epoch is
  // current. Any other case sends the plane back for a new translation and a new address.
  assign current = usable[index] && take[index] == plane_take;

  // The rest of an opened plane can be read only from a page of the same layout
  assign entry_lines = (PLANE == 0) ? entry[index].k_lines : entry[index].v_lines;
  assign matching = entry[index].format == plane_format &&
      (plane_format != FMT_COMP || entry_lines == plane_lines);

  // Cut bursts at 64 beats and at 4 KiB boundaries
  assign boundary = BEATS_W'(Lines) - BEATS_W'(address[11:LINE_SHIFT]);
  assign burst_beats = (remaining < PLANE_BEATS_W'(boundary)) ? BEATS_W'(remaining) : boundary;
  assign burst_last = PLANE_BEATS_W'(burst_beats) == remaining;
  assign ar_valid = phase == ISSUE_BURST && !stopped && current && region_free && push_ready;
  assign burst_go = ar_valid && ar_taken;
  assign ar_addr = address;
  assign ar_len = 8'(burst_beats - 1'b1);
  assign burst_entry = index;
  assign burst_take = plane_take;

  // Queue bursts and job ends for the drain
  always_comb begin
    push_valid = burst_go || (phase == ISSUE_MARK && push_ready);
    push_item.job_end = phase == ISSUE_MARK;
    push_item.gen = gen[job_ctx];
    push_item.sop = !opened;
    push_item.eop = burst_last;
    push_item.beats = burst_beats;
    push_item.plane.ctx = job_ctx;
    push_item.plane.format = plane_format;
    push_item.plane.block = plane_block;
    push_item.plane.token_lo = token_lo;
    push_item.plane.token_hi = token_hi;
    push_item.plane.lines = plane_lines;
  end

  // Report translation use
  assign use_valid = burst_go;
  assign use_index = index;
  assign format_fail_ctx = job_ctx;
  assign format_fail = phase == ISSUE_CHECK && !dead[job_ctx] && !job[job_ctx].empty && opened &&
      available && belongs && usable[index] && !matching;
  always_comb begin
    finish_valid = 1'b0;
    case (phase)
      ISSUE_CHECK:
      finish_valid = sweep || (!dead[job_ctx] && !job[job_ctx].empty && available && !belongs);
      ISSUE_SHIFT, ISSUE_BASE, ISSUE_ADDRESS: finish_valid = stopped;
      ISSUE_BURST: finish_valid = stopped || (burst_go && burst_last);
      default: finish_valid = 1'b0;
    endcase
  end
  assign finish_index = index;

  // Step through jobs, slots and bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= ISSUE_SEEK;
      next_order <= '0;
      pointer <= '0;
    end else begin
      if (finish_valid) begin
        pointer <= pointer + 1'b1;
      end
      case (phase)
        ISSUE_SEEK: begin
          if (found) begin
            phase <= ISSUE_CHECK;
          end
        end
        ISSUE_CHECK: begin
          if (dead[job_ctx] || job[job_ctx].empty) begin
            phase <= sweep ? ISSUE_CHECK : ISSUE_MARK;
          end else if (available && belongs && usable[index] && (!opened || matching)) begin
            phase <= ISSUE_SHIFT;
          end
        end
        ISSUE_SHIFT: phase <= stopped ? ISSUE_CHECK : ISSUE_BASE;
        ISSUE_BASE: phase <= stopped ? ISSUE_CHECK : ISSUE_ADDRESS;
        ISSUE_ADDRESS: phase <= stopped ? ISSUE_CHECK : ISSUE_BURST;
        ISSUE_BURST: begin
          if (stopped) begin
            phase <= ISSUE_CHECK;
          end else if (!current) begin
            phase <= ISSUE_CHECK;
          end else if (burst_go && burst_last) begin
            phase <= plane_last ? ISSUE_MARK : ISSUE_CHECK;
          end
        end
        ISSUE_MARK: begin
          if (push_ready) begin
            phase <= ISSUE_SEEK;
            next_order <= next_order + 1'b1;
          end
        end
        default: phase <= ISSUE_SEEK;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (phase == ISSUE_SEEK && found) begin
      job_ctx <= found_ctx;
    end
  end

  // Compute the address in three steps: shift, frame base, plane offset. An opened plane
  // keeps its geometry and resumes after its issued beats in the new page.
  always_ff @(posedge clk) begin
    case (phase)
      ISSUE_CHECK: begin
        plane_block <= slot[index].block;
        plane_last  <= slot[index].last;
        token_lo    <= slot[index].token_lo;
        token_hi    <= slot[index].token_hi;
        plane_page  <= entry[index].page;
        plane_take  <= take[index];
        if (!opened) begin
          plane_format <= entry[index].format;
          plane_lines  <= entry_lines;
        end
      end
      ISSUE_SHIFT: begin
        shifted_page <= ADDR_W'(plane_page) << frame_shift;
        plane_offset <= (PLANE == 0) ? '0 : ADDR_W'(1) << (frame_shift - 1'b1);
        if (!opened) begin
          done_beats <= '0;
          // Read a compressed plane whole, even when it is longer than the raw plane. A plane of
          // zero lines is still read for one line, so that the decoder sees it and fails the job.
          if (plane_format == FMT_COMP) begin
            first_beat  <= '0;
            plane_beats <= (plane_lines == '0) ? PLANE_BEATS_W'(1) : PLANE_BEATS_W'(plane_lines);
          end else begin
            first_beat  <= PLANE_BEATS_W'(token_lo) << beat_shift;
            plane_beats <= PLANE_BEATS_W'(token_hi - token_lo) << beat_shift;
          end
        end
      end
      ISSUE_BASE: begin
        frame <= kv_base + shifted_page;
        plane_offset <= plane_offset + (ADDR_W'(first_beat + done_beats) << LINE_SHIFT);
      end
      ISSUE_ADDRESS: begin
        address   <= frame + plane_offset;
        remaining <= plane_beats - done_beats;
      end
      ISSUE_BURST: begin
        if (burst_go) begin
          address    <= address + (ADDR_W'(burst_beats) << LINE_SHIFT);
          remaining  <= remaining - PLANE_BEATS_W'(burst_beats);
          done_beats <= done_beats + PLANE_BEATS_W'(burst_beats);
        end
      end
      default: begin
      end
    endcase
  end

  // Mark a plane opened from its first burst until its last one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened <= 1'b0;
    end else if (phase == ISSUE_SEEK) begin
      opened <= 1'b0;
    end else if (burst_go) begin
      opened <= !burst_last;
    end
  end

endmodule
