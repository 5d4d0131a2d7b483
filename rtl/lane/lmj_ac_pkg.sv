package lmj_ac_pkg;

  localparam int unsigned RangeWidth = 16;
  localparam int unsigned LowWidth = 24;
  localparam int unsigned LowWideWidth = 32;
  localparam int unsigned BitCountWidth = 4;
  localparam int unsigned ShiftWidth = 4;
  localparam int unsigned LeadWidth = 9;
  localparam int unsigned PassCountWidth = 8;
  localparam int unsigned DistortionWidth = 64;

  localparam logic [RangeWidth-1:0] RangeStart = 16'hFFFF;
  localparam logic [RangeWidth-1:0] RangeAligned = 16'h8000;
  localparam logic [LowWideWidth-1:0] AlignRound = 32'h0000_3FFF;
  localparam logic [LowWideWidth-1:0] AlignMask = 32'hFFFF_C000;
  localparam logic [7:0] RunByte = 8'hFF;

  localparam logic [31:0] HullMagic = 32'h4C4D_4855;
  localparam int unsigned RecordAreaBytes = 1024;
  localparam int unsigned BeatBytes = lmj_pkg::AxiDataWidth / 8;
  localparam int unsigned BurstBeats = 16;

  typedef enum logic [2:0] {
    OpMps = 3'd0,
    OpLps = 3'd1,
    OpBypass = 3'd2,
    OpPassEnd = 3'd3,
    OpFlush = 3'd4
  } ac_op_e;

  // field for field the layout of lmj_pkg::decision_t
  typedef struct packed {
    lmj_pkg::dec_kind_e kind;
    logic bit_value;
    logic [lmj_pkg::AcContextWidth-1:0] context_index;
    logic new_significant;
    logic refine_one;
    logic [lmj_pkg::SubbandWidth-1:0] subband;
    logic [lmj_pkg::PlaneWidth-1:0] plane;
  } ac_decision_t;

  // one optional byte, then run_count copies of 0xFF plus the carry
  typedef struct packed {
    logic has_byte;
    logic [7:0] data;
    logic [lmj_pkg::LengthWidth-1:0] run_count;
    logic run_carry;
    logic last;
  } ac_token_t;

  typedef struct packed {
    logic new_significant;
    logic refine_one;
    logic [lmj_pkg::SubbandWidth-1:0] subband;
    logic [lmj_pkg::PlaneWidth-1:0] plane;
  } ac_dist_t;

  // outcome of one coded item, one clock behind the interval update
  typedef struct packed {
    ac_dist_t events;
    logic pass_end;
    logic recorded;
    logic [lmj_pkg::LengthWidth-1:0] length;
    logic finished;
    logic overflow;
  } ac_event_t;

  typedef struct packed {
    logic [lmj_pkg::AxiDataWidth-1:0] data;
    logic last;
  } record_beat_t;

  typedef struct packed {
    logic [DistortionWidth-1:0] distortion;
    logic [PassCountWidth-1:0] passes;
    logic [lmj_pkg::LengthWidth-1:0] length;
  } hull_point_t;

  function automatic logic [ShiftWidth-1:0] leading_zeros(input logic [RangeWidth-1:0] value);
    logic [ShiftWidth-1:0] count;
    count = '0;
    for (int unsigned index = 0; index < RangeWidth; index++) begin
      if (value[index]) count = ShiftWidth'(RangeWidth - 1 - index);
    end
    return count;
  endfunction

endpackage
