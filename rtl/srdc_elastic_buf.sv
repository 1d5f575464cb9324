// Lane-column buffer between the front end and the equalizer
//
// Front-end beats are written in arrival order into a RAM of 4-column beats,
// and each sector leaves a start record (where its first history beat went)
// and an end record (how many beats hold columns, its status). The equalizer
// reads beats at any position it still holds, so overlap columns are read once
// for each neighbouring segment. It reports how far it still needs the data.
// A beat that finds the RAM full is dropped with the rest of its sector, and the
// sector's end record then counts only the beats kept and carries OVERRUN. The
// oldest needed position is registered before the fill compare, so a beat is
// free one clock after the equalizer lets it go.
module srdc_elastic_buf
  import srdc_pkg::*;
  import srdc_eq_pkg::*;
#(
    parameter int unsigned SecDepth = MaxInFlight,
    parameter int unsigned EndDepth = NumSlots
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         fe_valid_i,
    input  fe_beat_t                     fe_beat_i,
    output logic                         sec_valid_o,
    output eb_sector_t                   sec_o,
    input  logic                         sec_pop_i,
    output logic                         end_valid_o,
    output eb_end_t                      end_o,
    input  logic                         end_pop_i,
    output logic       [       PosW-1:0] wr_count_o,
    input  logic                         rd_en_i,
    input  logic       [    EbAddrW-1:0] rd_addr_i,
    output lane_col_t  [ColsPerBeat-1:0] rd_data_o,
    input  logic                         keep_valid_i,
    input  logic       [     EbPtrW-1:0] keep_ptr_i,
    output logic                         lost_o,
    output logic                         drop_o
);
  `include "srdc_assert.svh"

  localparam int unsigned SecCountW = $clog2(SecDepth + 1);
  localparam int unsigned EndCountW = $clog2(EndDepth + 1);

  logic in_sector_q;
  logic dropping_q;
  logic lost_q;
  logic [EbPtrW-1:0] wr_ptr_q;
  logic [PosW-1:0] wr_count_q;
  logic [SeqW-1:0] seq_q;

  logic beat_empty;
  logic beat_write;
  logic sector_open;
  logic sector_close;
  logic room;
  logic store;
  logic lose;
  logic cut;
  lane_col_t [ColsPerBeat-1:0] beat_cols;
  logic [ColsPerBeat*NumLanes*SampleW-1:0] beat_samples;
  logic [ColsPerBeat-1:0] beat_erase;

  eb_sector_t sec_push_data;
  eb_end_t end_push_data;
  logic sec_full;
  logic sec_empty;
  logic end_full;
  logic end_empty;
  logic [SecCountW-1:0] sec_count;
  logic [EndCountW-1:0] end_count;

  logic [ColsPerBeat*NumLanes*SampleW-1:0] rd_samples;
  logic [ColsPerBeat-1:0] rd_erase;

  // Beat classes
  assign beat_empty   = fe_valid_i && fe_beat_i.empty;
  assign beat_write   = fe_valid_i && !fe_beat_i.empty;
  assign sector_open  = beat_write && fe_beat_i.hist && !in_sector_q;
  assign sector_close = beat_write && fe_beat_i.eos;

  // Room against the oldest beat the equalizer needed a clock ago. That position never moves
  // back, so the registered one can only make the buffer look fuller than it is.
  logic [EbPtrW-1:0] keep_ptr;
  logic [EbPtrW-1:0] keep_ptr_q;
  logic [EbPtrW-1:0] fill;

  assign keep_ptr = keep_valid_i ? keep_ptr_i : (sec_valid_o ? sec_o.base : wr_ptr_q);
  assign fill = wr_ptr_q - keep_ptr_q;
  assign room = 32'(fill) < EbDepth;
  assign store = beat_write && !dropping_q && room;
  assign lose = beat_write && !dropping_q && !room;
  assign cut = dropping_q || lose;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_ptr_q <= '0;
    end else if (flush_i) begin
      keep_ptr_q <= '0;
    end else begin
      keep_ptr_q <= keep_ptr;
    end
  end

  // Columns past the end of the sector read as zero
  always_comb begin
    for (int c = 0; c < ColsPerBeat; c++) begin
      beat_cols[c] = fe_beat_i.col[c];
      if (fe_beat_i.eos && (c >= 32'(fe_beat_i.ncol))) begin
        beat_cols[c] = '0;
      end
      beat_samples[c*NumLanes*SampleW+:NumLanes*SampleW] = {beat_cols[c].lane1, beat_cols[c].lane0};
      beat_erase[c] = beat_cols[c].erase;
    end
  end

  // Writer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sector_q <= 1'b0;
      dropping_q  <= 1'b0;
      lost_q      <= 1'b0;
      wr_ptr_q    <= '0;
      wr_count_q  <= '0;
      seq_q       <= '0;
    end else if (flush_i) begin
      in_sector_q <= 1'b0;
      dropping_q  <= 1'b0;
      lost_q      <= 1'b0;
      wr_ptr_q    <= '0;
      wr_count_q  <= '0;
      seq_q       <= '0;
    end else begin
      if (store) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end

      if (sector_open) begin
        in_sector_q <= 1'b1;
        wr_count_q  <= PosW'(store);
      end else if (store) begin
        wr_count_q <= wr_count_q + 1'b1;
      end

      if (sector_close) begin
        in_sector_q <= 1'b0;
        dropping_q  <= 1'b0;
      end else if (lose) begin
        dropping_q <= 1'b1;
      end
      lost_q <= lose;

      if (sector_open || beat_empty) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  assign wr_count_o = wr_count_q;
  assign lost_o = lost_q;
  assign drop_o = beat_write && !store;

  // Sector records
  always_comb begin
    sec_push_data.empty    = fe_beat_i.empty;
    sec_push_data.seq      = seq_q;
    sec_push_data.base     = wr_ptr_q;
    sec_push_data.has_slot = fe_beat_i.has_slot;
    sec_push_data.slot     = fe_beat_i.slot;
    sec_push_data.tag      = fe_beat_i.tag;
    sec_push_data.status   = fe_beat_i.status;
  end

  // A cut sector ends on its last kept beat, which is full
  always_comb begin
    end_push_data.nbeats = wr_count_q - PosW'(HistBeats) + PosW'(fe_beat_i.ncol != '0);
    end_push_data.last_ncol = (fe_beat_i.ncol == '0) ? NcolW'(ColsPerBeat) : fe_beat_i.ncol;
    end_push_data.status = fe_beat_i.status;
    if (cut) begin
      end_push_data.nbeats = (wr_count_q > PosW'(HistBeats)) ? wr_count_q - PosW'(HistBeats) : '0;
      end_push_data.last_ncol = NcolW'(ColsPerBeat);
      end_push_data.status = fe_beat_i.status | status_t'(1 << StOverrun);
    end
  end

  srdc_fifo #(
      .T    (eb_sector_t),
      .Depth(SecDepth)
  ) u_sec_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (sector_open || beat_empty),
      .data_i (sec_push_data),
      .full_o (sec_full),
      .pop_i  (sec_pop_i),
      .data_o (sec_o),
      .empty_o(sec_empty),
      .count_o(sec_count)
  );

  srdc_fifo #(
      .T    (eb_end_t),
      .Depth(EndDepth)
  ) u_end_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (sector_close),
      .data_i (end_push_data),
      .full_o (end_full),
      .pop_i  (end_pop_i),
      .data_o (end_o),
      .empty_o(end_empty),
      .count_o(end_count)
  );

  assign sec_valid_o = !sec_empty;
  assign end_valid_o = !end_empty;

  // Column storage, samples and erasure flags kept apart to fit the register-file macro
  srdc_ram_1r1w #(
      .Depth(EbDepth),
      .Width(EbSampleW)
  ) u_sample_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (store),
      .waddr_i(wr_ptr_q[EbAddrW-1:0]),
      .wdata_i(beat_samples),
      .re_i   (rd_en_i),
      .raddr_i(rd_addr_i),
      .rdata_o(rd_samples)
  );

  srdc_ram_1r1w #(
      .Depth(EbDepth),
      .Width(ColsPerBeat)
  ) u_erase_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (store),
      .waddr_i(wr_ptr_q[EbAddrW-1:0]),
      .wdata_i(beat_erase),
      .re_i   (rd_en_i),
      .raddr_i(rd_addr_i),
      .rdata_o(rd_erase)
  );

  always_comb begin
    for (int c = 0; c < ColsPerBeat; c++) begin
      rd_data_o[c].lane0 = rd_samples[c*NumLanes*SampleW+:SampleW];
      rd_data_o[c].lane1 = rd_samples[c*NumLanes*SampleW+SampleW+:SampleW];
      rd_data_o[c].erase = rd_erase[c];
    end
  end

  `SRDC_ASSERT(NoWriteWhenFull, store |-> room, clk_i, rst_ni)
  `SRDC_ASSERT(DropOnlyInSector, dropping_q |-> in_sector_q, clk_i, rst_ni)
  `SRDC_ASSERT(FillInRange, 32'(fill) <= EbDepth, clk_i, rst_ni)
  `SRDC_ASSERT(KeepNeverBack, (keep_ptr - keep_ptr_q) <= (wr_ptr_q - keep_ptr_q), clk_i, rst_ni)
  `SRDC_ASSERT(NoSectorRecordOverflow, (sector_open || beat_empty) |-> !sec_full, clk_i, rst_ni)
  `SRDC_ASSERT(NoEndRecordOverflow, sector_close |-> !end_full, clk_i, rst_ni)
  `SRDC_ASSERT(EndRecordsFollowStarts, 32'(end_count) <= 32'(sec_count) + 1, clk_i, rst_ni)

  // Front-end beat framing
  `SRDC_ASSERT(
      EmptyBeatShape,
      beat_empty |-> (fe_beat_i.sos && fe_beat_i.eos && fe_beat_i.ncol == '0 && !fe_beat_i.hist),
      clk_i, rst_ni)
  `SRDC_ASSERT(EmptyBetweenSectors, beat_empty |-> !in_sector_q, clk_i, rst_ni)
  `SRDC_ASSERT(DataInsideSector, (beat_write && !fe_beat_i.hist) |-> in_sector_q, clk_i, rst_ni)
  `SRDC_ASSERT(
      HistBeforeData,
      (beat_write && fe_beat_i.hist && in_sector_q && !dropping_q) |-> (wr_count_q < PosW'(HistBeats)),
      clk_i, rst_ni)
  `SRDC_ASSERT(
      SosOnFirstData,
      (beat_write && !fe_beat_i.hist && !dropping_q) |-> (fe_beat_i.sos == (wr_count_q == PosW'(HistBeats))),
      clk_i, rst_ni)
  `SRDC_ASSERT(
      FullBeatsBeforeEos,
      (beat_write && !fe_beat_i.eos && !fe_beat_i.hist) |-> (32'(fe_beat_i.ncol) == ColsPerBeat),
      clk_i, rst_ni)
  `SRDC_COVER(CoverLoss, lose, clk_i, rst_ni)
  `SRDC_COVER(CoverLossAtOpen, lose && sector_open, clk_i, rst_ni)

  `SRDC_ASSERT(NcolInRange, fe_valid_i |-> (32'(fe_beat_i.ncol) <= ColsPerBeat), clk_i, rst_ni)
  `SRDC_ASSERT(SectorLengthInRange, sector_close |-> (wr_count_q < PosW'(HistBeats + 16384)),
               clk_i, rst_ni)

endmodule
