// Column assembly and sector framing.
// Recovered samples of both readers go into a small ring by sample index. Once
// the sync mark is found and column 0 exists, the reader sends two history
// beats and then the data columns four at a time, in the lane layout of the
// sector's mode, and closes the sector with eos when the last column is in or
// the read was aborted. Sectors without data, retired descriptors and sectors
// aborted before their run leave as one empty beat. The last two wait in a queue
// until the sectors that ran before them have closed.
module srdc_col_assembly
  import srdc_pkg::*;
  import srdc_fe_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    // Sector as latched at the run start
    input  logic                         port_run_start_i,
    input  logic                         port_busy_i,
    input  logic                         port_live_i,
    input  logic     [         GenW-1:0] port_gen_i,
    input  mode_e                        mode_i,
    input  logic     [         LenW-1:0] length_i,
    input  logic                         has_slot_i,
    input  logic     [        SlotW-1:0] slot_i,
    input  logic     [         TagW-1:0] tag_i,
    input  status_t                      status_i,
    // Paired sector aborted before its run
    input  logic                         held_abort_i,
    input  logic                         held_has_slot_i,
    input  logic     [        SlotW-1:0] held_slot_i,
    input  logic     [         TagW-1:0] held_tag_i,
    input  status_t                      held_status_i,
    // One clock of recovered samples
    input  logic                         run_start_i,
    input  logic     [         GenW-1:0] gen_i,
    input  logic                         abort_i,
    input  logic                         nom_end_i,
    input  logic                         closed_i,
    input  logic     [SamplesPerClk-1:0] valid_i,
    input  rsample_t [SamplesPerClk-1:0] sample_i,
    input  logic     [      SmpIdxW-1:0] kbase_i,
    input  logic                         found_i,
    input  logic     [      SmpIdxW-1:0] ks_i,
    input  logic                         slip_i,
    // Retired descriptors
    input  logic                         retire_valid_i,
    output logic                         retire_ready_o,
    input  logic     [         TagW-1:0] retire_tag_i,
    input  status_t                      retire_status_i,
    // Results
    output logic                         fe_valid_o,
    output fe_beat_t                     fe_beat_o,
    output logic                         sec_end_o,
    output logic                         erase_inc_o,
    output logic     [        SlotW-1:0] erase_slot_o,
    output logic     [        NcolW-1:0] erase_cols_o,
    output logic                         slip_o,
    output logic     [        SlotW-1:0] slip_slot_o,
    output logic                         sync_o,
    output logic                         sync_found_o,
    output logic     [        SlotW-1:0] sync_slot_o
);
  `include "srdc_assert.svh"

  localparam int unsigned IdxW = SmpIdxW + 1;
  localparam int unsigned ColW = LenW + 2;
  localparam int unsigned HistCols = EqHistCols;
  localparam int unsigned QueueCountW = $clog2(EmptyQueueDepth + 1);

  typedef logic signed [IdxW-1:0] idx_t;

  // Sector state
  logic open_q, ended_q, found_q, trunc_q, stream_q, abort_q, closed_q, sync_sent_q;
  logic srtr_q, conv_q;
  logic [GenW-1:0] gen_q;
  logic [LenW-1:0] length_q;
  logic has_slot_q;
  logic [SlotW-1:0] slot_q;
  logic [TagW-1:0] tag_q;
  status_t status_q;
  idx_t wr_k_q, kstart_q, klast_q, rd_k_q;
  logic [ColW-1:0] limit_q, complete_q, col_read_q;

  // Ring of recovered samples
  rsample_t ring_q[RingDepth];
  logic [SamplesPerClk-1:0] write_en;
  logic [2:0] count;

  assign write_en = (run_start_i || (open_q && !ended_q)) ? valid_i : '0;
  assign count = 3'(valid_i[0]) + 3'(valid_i[1]) + 3'(valid_i[2]) + 3'(valid_i[3]);

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SamplesPerClk; j++) begin
      if (write_en[j]) begin
        ring_q[RingAddrW'(kbase_i+SmpIdxW'(j))] <= sample_i[j];
      end
    end
  end

  // End of the data, mark found before this clock
  logic last_in;
  always_comb begin
    last_in = 1'b0;
    for (int j = 0; j < SamplesPerClk; j++) begin
      if (write_en[j] && found_q && (idx_t'(kbase_i) + idx_t'(j) == klast_q)) begin
        last_in = 1'b1;
      end
    end
  end

  logic data_end, miss_end, abort_now, close_now, miss_report;
  assign data_end = open_q && !ended_q && last_in;
  assign miss_end = open_q && !ended_q && nom_end_i && !found_q;
  assign abort_now = open_q && !ended_q && abort_i;
  assign close_now = open_q && !ended_q && closed_i && !found_q;
  assign miss_report = (close_now || miss_end) && !sync_sent_q;

  // Complete columns counted from column -8
  idx_t written;
  logic [ColW-1:0] complete_d;
  assign written = wr_k_q - kstart_q;

  always_comb begin
    idx_t cols;
    cols = srtr_q ? (written >>> 1) : written;
    if (cols < 0) begin
      complete_d = '0;
    end else if (cols > idx_t'(limit_q)) begin
      complete_d = limit_q;
    end else begin
      complete_d = ColW'(cols);
    end
  end

  // Beat reader
  logic [ColW-1:0] avail, remaining;
  logic last_beat, full_beat, emit;
  logic [NcolW-1:0] ncol;

  assign avail = complete_q - col_read_q;
  assign remaining = limit_q - col_read_q;
  assign last_beat = stream_q && (remaining <= ColW'(ColsPerBeat)) && (avail == remaining);
  assign full_beat = stream_q && (avail >= ColW'(ColsPerBeat)) && !last_beat;
  assign emit = last_beat || full_beat;
  assign ncol = last_beat ? NcolW'(remaining) : NcolW'(ColsPerBeat);

  fe_beat_t data_beat;
  logic [NcolW-1:0] erased;

  always_comb begin
    data_beat = '0;
    erased = '0;
    for (int i = 0; i < ColsPerBeat; i++) begin
      rsample_t first;
      sample_t second_y0;
      logic second_f0;
      idx_t k_first, k_second;
      k_first = srtr_q ? rd_k_q + idx_t'(2 * i) : rd_k_q + idx_t'(i);
      k_second = k_first + 1'b1;
      first = (k_first < 0) ? '0 : ring_q[RingAddrW'(k_first)];
      second_y0 = (k_second < 0) ? '0 : ring_q[RingAddrW'(k_second)].y0;
      second_f0 = (k_second >= 0) && ring_q[RingAddrW'(k_second)].f0;
      if (NcolW'(i) < ncol) begin
        data_beat.col[i].lane0 = first.y0;
        if (srtr_q) begin
          data_beat.col[i].lane1 = second_y0;
          data_beat.col[i].erase = first.f0 || second_f0;
        end else if (conv_q) begin
          data_beat.col[i].erase = first.f0;
        end else begin
          data_beat.col[i].lane1 = first.y1;
          data_beat.col[i].erase = first.f0 || first.f1;
        end
        erased += NcolW'(data_beat.col[i].erase);
      end
    end
    data_beat.ncol = ncol;
    data_beat.hist = col_read_q < ColW'(HistCols);
    data_beat.sos = col_read_q == ColW'(HistCols);
    data_beat.eos = last_beat;
    data_beat.has_slot = 1'b1;
    data_beat.slot = slot_q;
    data_beat.tag = tag_q;
    if (last_beat) begin
      data_beat.status = status_q;
      data_beat.status[StTruncated] = status_q[StTruncated] || trunc_q;
    end
  end

  // Empty beat of a sector without data
  logic empty_pend_q;
  status_t empty_status_q;
  logic close_empty;
  assign close_empty = empty_pend_q && !stream_q;

  // Sectors between the run start at the ports and their closing beat
  logic [RunCountW-1:0] run_count_q, close_count_q, inflight;
  logic closing;
  logic retire_take;

  assign closing = (emit && last_beat) || close_empty;
  assign retire_take = retire_valid_i && retire_ready_o;
  assign inflight = run_count_q - close_count_q;

  // Empty packets waiting for the sectors ahead of them
  // A retire is taken only while no paired sector is at the ports, so it never meets the abort
  // of a held sector. Each entry leaves once every sector that had run before it has closed.
  empty_entry_t queue_in, queue_head;
  logic queue_push, queue_out, queue_none, queue_full, queue_idle_d;
  logic [QueueCountW-1:0] queue_count;

  always_comb begin
    queue_in = '{
        tag: retire_tag_i,
        status: retire_status_i,
        has_slot: 1'b0,
        slot: '0,
        after: run_count_q
    };
    if (held_abort_i) begin
      queue_in = '{
          tag: held_tag_i,
          status: held_status_i | status_t'(1 << StTruncated),
          has_slot: held_has_slot_i,
          slot: held_slot_i,
          after: run_count_q
      };
    end
  end

  assign queue_push = retire_take || held_abort_i;
  assign queue_out = !queue_none && (queue_head.after == close_count_q) && !emit && !close_empty;
  assign queue_idle_d = !queue_push && (queue_none || (queue_count == QueueCountW'(1) && queue_out));

  srdc_fifo #(
      .T    (empty_entry_t),
      .Depth(EmptyQueueDepth)
  ) u_empty_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (queue_push),
      .data_i (queue_in),
      .full_o (queue_full),
      .pop_i  (queue_out),
      .data_o (queue_head),
      .empty_o(queue_none),
      .count_o(queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_count_q <= '0;
      close_count_q <= '0;
      retire_ready_o <= 1'b0;
    end else if (flush_i) begin
      run_count_q <= '0;
      close_count_q <= '0;
      retire_ready_o <= 1'b0;
    end else begin
      run_count_q <= run_count_q + RunCountW'(port_run_start_i);
      close_count_q <= close_count_q + RunCountW'(closing);
      retire_ready_o <= !port_busy_i && queue_idle_d;
    end
  end

  // Sector state updates
  logic [ColW-1:0] hist_limit;
  assign hist_limit = ColW'(HistCols) + ColW'(length_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      ended_q <= 1'b0;
      found_q <= 1'b0;
      trunc_q <= 1'b0;
      stream_q <= 1'b0;
      abort_q <= 1'b0;
      closed_q <= 1'b0;
      sync_sent_q <= 1'b0;
      empty_pend_q <= 1'b0;
      empty_status_q <= '0;
      srtr_q <= 1'b0;
      conv_q <= 1'b0;
      gen_q <= '0;
      length_q <= '0;
      has_slot_q <= 1'b0;
      slot_q <= '0;
      tag_q <= '0;
      status_q <= '0;
      wr_k_q <= '0;
      kstart_q <= '0;
      klast_q <= '0;
      rd_k_q <= '0;
      limit_q <= '0;
      complete_q <= '0;
      col_read_q <= '0;
    end else if (flush_i) begin
      open_q <= 1'b0;
      ended_q <= 1'b0;
      found_q <= 1'b0;
      trunc_q <= 1'b0;
      stream_q <= 1'b0;
      abort_q <= 1'b0;
      closed_q <= 1'b0;
      sync_sent_q <= 1'b0;
      empty_pend_q <= 1'b0;
      complete_q <= '0;
      col_read_q <= '0;
    end else begin
      complete_q <= complete_d;
      abort_q <= abort_now;

      // Open a sector
      if (run_start_i) begin
        open_q <= 1'b1;
        ended_q <= 1'b0;
        found_q <= 1'b0;
        trunc_q <= 1'b0;
        stream_q <= 1'b0;
        closed_q <= 1'b0;
        sync_sent_q <= 1'b0;
        empty_pend_q <= 1'b0;
        gen_q <= gen_i;
        srtr_q <= mode_i == ModeSrtr;
        conv_q <= mode_i == ModeConv;
        length_q <= length_i;
        has_slot_q <= has_slot_i;
        slot_q <= slot_i;
        tag_q <= tag_i;
        status_q <= status_i;
        wr_k_q <= idx_t'(count);
        limit_q <= '0;
        col_read_q <= '0;
      end else if (|write_en) begin
        wr_k_q <= idx_t'(kbase_i) + idx_t'(count);
      end

      // Window closed without a mark, and the sync result
      if (close_now) begin
        closed_q <= 1'b1;
      end
      if (miss_report || (found_i && open_q && !ended_q)) begin
        sync_sent_q <= 1'b1;
      end

      // Mark found
      if (found_i && open_q && !ended_q) begin
        found_q <= 1'b1;
        kstart_q <= idx_t'(ks_i) + (srtr_q ? idx_t'(2 - 2 * HistCols) : idx_t'(1 - HistCols));
        klast_q <= srtr_q ? idx_t'(ks_i) + (idx_t'(length_q) <<< 1) + 1'b1 :
                            idx_t'(ks_i) + idx_t'(length_q);
        rd_k_q <= idx_t'(ks_i) + (srtr_q ? idx_t'(2 - 2 * HistCols) : idx_t'(1 - HistCols));
        limit_q <= hist_limit;
      end

      // Start streaming once column 0 exists
      if (open_q && found_q && has_slot_q && !stream_q && !trunc_q &&
          complete_q > ColW'(HistCols)) begin
        stream_q <= 1'b1;
      end

      // Extent ends
      if (data_end) begin
        ended_q <= 1'b1;
        if (!has_slot_q) begin
          empty_pend_q   <= 1'b1;
          empty_status_q <= status_q;
        end
      end
      if (miss_end) begin
        ended_q <= 1'b1;
        empty_pend_q <= 1'b1;
        empty_status_q <= status_q | status_t'(1 << StSyncMiss);
      end
      if (abort_now) begin
        ended_q <= 1'b1;
      end

      // Abort, a clock later so complete_q has every written sample
      if (abort_q) begin
        trunc_q <= 1'b1;
        if (found_q && has_slot_q && complete_q > ColW'(HistCols)) begin
          limit_q  <= complete_q;
          stream_q <= 1'b1;
        end else begin
          stream_q <= 1'b0;
          empty_pend_q <= 1'b1;
          empty_status_q <= status_q | status_t'(1 << StTruncated) |
                            (closed_q ? status_t'(1 << StSyncMiss) : '0);
        end
      end

      // Reader
      if (emit) begin
        col_read_q <= col_read_q + ColW'(ncol);
        rd_k_q <= rd_k_q + (srtr_q ? idx_t'(ncol) <<< 1 : idx_t'(ncol));
      end
      if (closing) begin
        open_q <= 1'b0;
        stream_q <= 1'b0;
        empty_pend_q <= 1'b0;
      end
    end
  end

  // Output beat
  fe_beat_t beat_d;
  logic beat_valid_d;

  always_comb begin
    beat_d = '0;
    beat_valid_d = 1'b0;
    if (emit) begin
      beat_d = data_beat;
      beat_valid_d = 1'b1;
    end else if (close_empty) begin
      beat_d.empty = 1'b1;
      beat_d.sos = 1'b1;
      beat_d.eos = 1'b1;
      beat_d.has_slot = has_slot_q;
      beat_d.slot = slot_q;
      beat_d.tag = tag_q;
      beat_d.status = empty_status_q;
      beat_valid_d = 1'b1;
    end else if (queue_out) begin
      beat_d.empty = 1'b1;
      beat_d.sos = 1'b1;
      beat_d.eos = 1'b1;
      beat_d.has_slot = queue_head.has_slot;
      beat_d.slot = queue_head.slot;
      beat_d.tag = queue_head.tag;
      beat_d.status = queue_head.status;
      beat_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_valid_o <= 1'b0;
      fe_beat_o <= '0;
      sec_end_o <= 1'b0;
      erase_inc_o <= 1'b0;
      erase_slot_o <= '0;
      erase_cols_o <= '0;
      slip_o <= 1'b0;
      slip_slot_o <= '0;
      sync_o <= 1'b0;
      sync_found_o <= 1'b0;
      sync_slot_o <= '0;
    end else if (flush_i) begin
      fe_valid_o <= 1'b0;
      fe_beat_o <= '0;
      sec_end_o <= 1'b0;
      erase_inc_o <= 1'b0;
      slip_o <= 1'b0;
      sync_o <= 1'b0;
    end else begin
      fe_valid_o <= beat_valid_d;
      fe_beat_o <= beat_d;
      // An abort at the ports, even after the extent ended, takes the place of sec_end_o
      sec_end_o <= (data_end || miss_end) && port_live_i && (port_gen_i == gen_q);
      erase_inc_o <= emit && !data_beat.hist && (erased != '0);
      erase_slot_o <= slot_q;
      erase_cols_o <= erased;
      slip_o <= slip_i && open_q && !ended_q && has_slot_q;
      slip_slot_o <= slot_q;
      sync_o <= has_slot_q && ((found_i && open_q && !ended_q && !found_q) || miss_report);
      sync_found_o <= !miss_report;
      sync_slot_o <= slot_q;
    end
  end

  `SRDC_ASSERT(OpenOnlyWhenClosed, run_start_i |-> !open_q, clk_i, rst_ni)
  `SRDC_ASSERT(RingNoOverrun, stream_q |-> (wr_k_q - rd_k_q) <= idx_t'(RingDepth), clk_i, rst_ni)
  `SRDC_ASSERT(OneBeatSource, !(emit && close_empty), clk_i, rst_ni)
  `SRDC_ASSERT(QueuedBeforeLaterBeats,
               !queue_none && queue_head.after == close_count_q |-> !emit && !close_empty, clk_i,
               rst_ni)
  `SRDC_ASSERT(QueuedAheadBounded, !queue_none |-> queue_head.after - close_count_q <= inflight,
               clk_i, rst_ni)
  `SRDC_ASSERT(InflightBounded, inflight != 2'd3, clk_i, rst_ni)
  `SRDC_ASSERT(OneQueueSource, !(retire_take && held_abort_i), clk_i, rst_ni)
  `SRDC_ASSERT(QueueRoom, queue_push |-> !queue_full, clk_i, rst_ni)
  `SRDC_ASSERT(ReadBehindWrite, emit |-> (col_read_q + ColW'(ncol)) <= complete_q, clk_i, rst_ni)

endmodule
