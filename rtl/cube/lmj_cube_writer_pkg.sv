package lmj_cube_writer_pkg;

  import lmj_pkg::*;

  // the widest run is 40 bytes at byte offset 8, which spans three beats
  localparam int unsigned WindowBeats = 3;
  localparam int unsigned WindowBytes = WindowBeats * AxiStrbWidth;
  localparam int unsigned WindowBits = WindowBeats * AxiDataWidth;
  localparam int unsigned BeatCountWidth = 2;
  localparam int unsigned RunIndexWidth = 5;
  localparam int unsigned Sources = 6;
  localparam int unsigned SourceWidth = 3;
  localparam int unsigned CubeOffsetWidth = 16;
  localparam logic [AxiAddrWidth-1:0] BufferStride = 32'h00A0_0000;
  localparam int unsigned PageBytes = 4096;

  // Level 3 keeps four band-lines in its row stores. Its runs are the shortest and it is
  // served last on the bus, and with two band-lines it stalls the 9/7 transform.
  function automatic int unsigned row_parts(input int unsigned level);
    return (level == 3) ? 4 : 2;
  endfunction

  // one subband row run, placed in its beats
  typedef struct packed {
    logic write;
    logic finish;
    tag_t tag;
    logic [AxiAddrWidth-1:0] addr;
    logic [BeatCountWidth-1:0] beats;
    logic [BeatCountWidth-1:0] first_beats;
    logic [WindowBits-1:0] data;
    logic [WindowBytes-1:0] strb;
  } run_t;

  // run granted to the bus side, with its row collector
  typedef struct packed {
    run_t run;
    logic [SourceWidth-1:0] source;
  } issue_t;

  // beats of one burst, as window beat indices
  typedef struct packed {
    logic [WindowBits-1:0] data;
    logic [WindowBytes-1:0] strb;
    logic [BeatCountWidth-1:0] first_beat;
    logic [BeatCountWidth-1:0] last_beat;
  } write_data_t;

  // one coefficient handed to a row collector
  typedef struct packed {
    logic coef_valid;
    store_coef_t coef;
    logic [BandWidth-1:0] band;
    logic [PixelWidth-1:0] pixel;
    logic [LineWidth-1:0] line;
    tag_t tag;
    logic finish;
    logic drop;
  } row_item_t;

  function automatic logic [CoefWidth-1:0] magnitude_of(input coef_t value);
    return value[CoefWidth-1] ? CoefWidth'(-value) : CoefWidth'(value);
  endfunction

  function automatic logic over_range(input coef_t value);
    return magnitude_of(value) > CoefWidth'({MagWidth{1'b1}});
  endfunction

  function automatic store_coef_t sign_magnitude(input coef_t value);
    return {
      value[CoefWidth-1], over_range(value) ? {MagWidth{1'b1}} : MagWidth'(magnitude_of(value))
    };
  endfunction

endpackage
