package lmj_pkt_pkg;

  import lmj_pkg::*;

  localparam logic [31:0] PacketMagic = 32'h4c4d_4a50;
  localparam int unsigned WordBytes = AxiStrbWidth;
  localparam int unsigned WordShift = $clog2(WordBytes);
  localparam int unsigned HullBytes = 1024;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned BeatCountWidth = $clog2(MaxBurstBeats + 1);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned WordCountWidth = LengthWidth - WordShift + 1;
  localparam int unsigned DescIndexWidth = 16;

  typedef logic [WordCountWidth-1:0] word_count_t;
  typedef logic [AxiDataWidth-1:0] word_t;

  // header flag bits
  typedef struct packed {
    logic [2:0] zero;
    logic over_budget;
    logic slot_overflow;
    logic saturated;
    logic overlong;
    logic filled;
  } header_flags_t;

  // trailer flag bits
  typedef struct packed {
    logic [4:0] zero;
    logic cube_lpddr_error;
    logic ecc_error;
    logic read_error;
  } trailer_flags_t;

  // descriptor fields known when a packet starts
  typedef struct packed {
    tag_t tag;
    logic [JobWidth-1:0] job;
    logic [StripeNumWidth-1:0] stripe;
    logic [CubeWidth-1:0] cube;
    logic stripe_end;
    logic job_end;
    logic truncated;
    logic overlong;
    logic [LengthWidth-1:0] start;
    logic [LengthWidth-1:0] length;
  } packet_desc_t;

  // what the assembler needs to build one packet
  typedef struct packed {
    tag_t tag;
    logic [JobWidth-1:0] job;
    logic [StripeNumWidth-1:0] stripe;
    logic [CubeWidth-1:0] cube;
    mode_e mode;
    filter_e filter;
    logic [PlaneWidth-1:0] top_planes;
    weight_t weight;
    logic [BandCountWidth-1:0] bands;
    logic [LengthWidth-1:0] payload_bytes;
    logic [LengthWidth-1:0] stream_bytes;
    word_count_t payload_words;
    header_flags_t header_flags;
    trailer_flags_t trailer_flags;
  } packet_info_t;

  // what the writer needs to close a packet with its trailer
  typedef struct packed {
    logic [LengthWidth-1:0] payload_bytes;
    trailer_flags_t flags;
  } trailer_info_t;

  // one beat returned by the lpddr read client
  typedef struct packed {
    word_t data;
    logic  error;
  } read_beat_t;

  // one write burst waiting for its response
  typedef struct packed {
    logic descriptor;
    logic packet_last;
    tag_t tag;
  } write_track_t;

  // one burst waiting for its data beats
  typedef struct packed {
    logic descriptor;
    logic packet_last;
    tag_t tag;
    logic [BeatCountWidth-1:0] beats;
  } write_order_t;

endpackage
