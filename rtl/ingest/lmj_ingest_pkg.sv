package lmj_ingest_pkg;

  // entries of the input fifo
  typedef enum logic [2:0] {
    EntrySample = 3'd0,
    EntrySampleFillBand = 3'd1,
    EntryFillSample = 3'd2,
    EntryFillSampleFillBand = 3'd3,
    EntryFillLine = 3'd4,
    EntryAbort = 3'd5,
    EntryFlag = 3'd6
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e kind;
    logic [lmj_pkg::StreamDataWidth-1:0] payload;
  } entry_t;

  // assembled beat ahead of the bad-pixel stage, sample not yet level shifted
  typedef struct packed {
    logic [lmj_pkg::SampleWidth-1:0] sample;
    logic fill;
    logic [lmj_pkg::BandWidth-1:0] band;
    logic [lmj_pkg::PixelWidth-1:0] pixel;
    logic [lmj_pkg::LineWidth-1:0] line;
    lmj_pkg::tag_t tag;
    logic first;
    logic last;
    logic marker;
  } sample_beat_t;

  localparam logic [lmj_pkg::SampleWidth-1:0] FillSample = lmj_pkg::SampleWidth'(lmj_pkg::SampleOffset);

  // flag entry payload bits
  localparam int unsigned FlagOverlongBit = 0;
  localparam int unsigned FlagExtraBit = 1;

  // Every entry but abort carries the low bits of its stripe number in the top of its payload,
  // above the sample, so the assembly can find the next stripe after an uncorrectable word.
  localparam int unsigned EntryStripeWidth = 2;
  localparam int unsigned EntryStripeLsb = lmj_pkg::StreamDataWidth - EntryStripeWidth;

  // error log reasons
  localparam lmj_pkg::ingest_log_e LogNoBuffer = lmj_pkg::IngestLogNoBuffer;
  localparam lmj_pkg::ingest_log_e LogOverflow = lmj_pkg::IngestLogOverflow;

  function automatic logic fills_before(input entry_kind_e kind);
    return (kind == EntryFillSample) || (kind == EntryFillSampleFillBand);
  endfunction

  function automatic logic fills_after(input entry_kind_e kind);
    return (kind == EntrySampleFillBand) || (kind == EntryFillSampleFillBand);
  endfunction

  // kinds that fill positions of the stripe
  function automatic logic takes_positions(input entry_kind_e kind);
    return (kind == EntrySample) || (kind == EntrySampleFillBand) || (kind == EntryFillSample)
        || (kind == EntryFillSampleFillBand) || (kind == EntryFillLine);
  endfunction

endpackage
