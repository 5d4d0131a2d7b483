package lmj_pkg;

  // configuration
  typedef struct packed {
    int unsigned num_lanes;
    int unsigned max_bands;
    int unsigned strip_pixels;
    int unsigned stripe_lines;
    int unsigned segment_bands;
    int unsigned levels;
    int unsigned ingest_fifo_depth;
    int unsigned lpddr_max_reads;
    int unsigned lpddr_max_writes;
    int unsigned record_slots;
    int unsigned coef_buffers;
    int unsigned hull_record_bytes;
    int unsigned max_hull_points;
    int unsigned engine_id;
  } cfg_t;

  localparam cfg_t DefaultCfg = '{
    num_lanes: 4,
    max_bands: 256,
    strip_pixels: 512,
    stripe_lines: 32,
    segment_bands: 16,
    levels: 3,
    ingest_fifo_depth: 16384,
    lpddr_max_reads: 16,
    lpddr_max_writes: 16,
    record_slots: 8,
    coef_buffers: 3,
    hull_record_bytes: 1024,
    max_hull_points: 48,
    engine_id: 32'h4c4d_0001
  };

  // widths
  localparam int unsigned SampleWidth = 14;
  localparam int unsigned CoefWidth = 24;
  localparam int unsigned StoreWidth = 20;
  localparam int unsigned MagWidth = StoreWidth - 1;
  localparam int unsigned PlaneWidth = 5;
  localparam int unsigned BandWidth = 8;
  localparam int unsigned BandCountWidth = 9;
  localparam int unsigned PixelWidth = 9;
  localparam int unsigned LineWidth = 5;
  localparam int unsigned TagWidth = 3;
  localparam int unsigned CubeWidth = 8;
  localparam int unsigned LaneWidth = 2;
  localparam int unsigned JobWidth = 8;
  localparam int unsigned StripeNumWidth = 16;
  localparam int unsigned LengthWidth = 32;
  localparam int signed SampleOffset = 8192;

  // lifting unit, latencies in clocks from the predict operands
  localparam int unsigned LiftFracBits = 14;
  localparam int unsigned LiftLatency = 1;
  localparam int unsigned LiftScaleLatency = 1;

  // cube geometry
  localparam int unsigned CubeCoefs = 16384;
  localparam int unsigned CubeBytes = 40960;
  localparam int unsigned LeafWords = 4096;
  localparam int unsigned LeafAddrWidth = 12;
  localparam int unsigned LeafWordWidth = 4 * StoreWidth;
  localparam int unsigned OctreeWords = 582;
  localparam int unsigned OctreeAddrWidth = 10;
  localparam int unsigned OctreeWordWidth = 8 * PlaneWidth;
  localparam int unsigned InitialSets = 22;
  localparam int unsigned Subbands = 22;
  localparam int unsigned SubbandWidth = 5;
  localparam int unsigned CoefAddrWidth = 14;

  // bus widths
  localparam int unsigned AxiAddrWidth = 32;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned StreamDataWidth = 16;

  // packet layout
  localparam int unsigned PacketHeaderBytes = 32;
  localparam int unsigned PacketTrailerBytes = 16;
  localparam int unsigned DescriptorBytes = 16;
  localparam int unsigned PacketOverheadBytes = PacketHeaderBytes + PacketTrailerBytes;

  // arithmetic coder
  localparam int unsigned AcStates = 48;
  localparam int unsigned AcStateWidth = 6;
  localparam int unsigned AcContexts = 73;
  localparam int unsigned AcContextWidth = 7;

  typedef enum logic [1:0] {
    ModeLossless = 2'd0,
    ModeFixedRate = 2'd1,
    ModeFixedQuality = 2'd2
  } mode_e;

  typedef enum logic {
    Filter53 = 1'b0,
    Filter97 = 1'b1
  } filter_e;

  // Region-of-interest priority w of a cube, 0 to 3: two bits per 32-pixel column j in the
  // register of segment k, cube c = 16k + j. A cube's cap in quarter shares is
  // floor(cube_cap x 2^w x N / S), at most 8 x 255, so eleven bits.
  localparam int unsigned WeightWidth = 2;
  localparam int unsigned Weights = 4;
  localparam int unsigned WeightRegs = 16;
  localparam int unsigned WeightCapWidth = 11;
  localparam int unsigned WeightBinStep = 16;
  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic [WeightRegs-1:0][31:0] weight_table_t;
  typedef logic [Weights-1:0][WeightCapWidth-1:0] weight_caps_t;

  // stripe record
  typedef struct packed {
    logic fill;
    logic overlong;
    logic extra_bands;
    logic dropped;
    logic lpddr_error;
    logic ecc_error;
    logic saturated;
    logic slot_overflow;
  } stripe_flags_t;

  // lpddr layout of a job, carried with each of its stripes
  typedef struct packed {
    logic [AxiAddrWidth-1:0] coef_base;
    logic [AxiAddrWidth-1:0] stream_base;
    logic [LengthWidth-1:0]  slot_bytes;
  } layout_t;

  typedef struct packed {
    logic valid;
    logic [JobWidth-1:0] job;
    logic [StripeNumWidth-1:0] stripe;
    logic last_stripe;
    logic [BandCountWidth-1:0] bands;
    filter_e filter;
    mode_e mode;
    logic [LengthWidth-1:0] budget;
    logic [PlaneWidth-1:0] quality_plane;
    logic [7:0] cube_cap;
    logic [1:0] coef_buffer;
    logic stream_area;
    layout_t layout;
    stripe_flags_t flags;
    logic [15:0] fill_segments;
    logic [15:0] fill_columns;
    logic badpix;
    weight_caps_t weight_caps;
  } stripe_rec_t;

  typedef logic [TagWidth-1:0] tag_t;

  // bad-pixel map, one bit per detector element, one band's 32 pixels a word
  localparam int unsigned MapWords = 4096;
  localparam int unsigned MapAddrWidth = 12;
  localparam int unsigned MapWordWidth = 32;

  // Map access from the registers. The request is held until done, which pulses once with the
  // read data. Control raises it only while the engine is idle.
  typedef struct packed {
    logic valid;
    logic write;
    logic [MapAddrWidth-1:0] index;
    logic [MapWordWidth-1:0] data;
  } map_req_t;

  typedef struct packed {
    logic done;
    logic [MapWordWidth-1:0] data;
  } map_rsp_t;
  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic [StoreWidth-1:0] store_coef_t;

  // transform streams
  typedef struct packed {
    coef_t data;
    logic [BandWidth-1:0] band;
    logic [PixelWidth-1:0] pixel;
    logic [LineWidth-1:0] line;
    tag_t tag;
    logic first;
    logic last;
    logic abort;
  } dwt_beat_t;

  typedef struct packed {
    logic lo_valid;
    coef_t lo;
    logic [LineWidth-1:0] lo_line;
    logic hi_valid;
    coef_t hi;
    logic [LineWidth-1:0] hi_line;
    logic [BandWidth-1:0] band;
    logic [PixelWidth-1:0] pixel;
    tag_t tag;
    logic first;
    logic last;
    logic abort;
  } dwt_pair_t;

  // stripe events
  typedef struct packed {
    logic valid;
    tag_t tag;
  } tag_event_t;

  // Memory errors of one unit, with the stripe tag where the unit knows it. A tag without double
  // names one more stripe of an error already counted, which is logged and flagged but not counted.
  typedef struct packed {
    logic single;
    logic double;
    logic has_tag;
    tag_t tag;
  } ecc_event_t;

  // units that report memory errors, in the order of control's event port
  localparam int unsigned EccUnits = 12;
  localparam int unsigned EccIngest = 0;
  localparam int unsigned EccSpectral = 1;
  localparam int unsigned EccAlong = 2;
  localparam int unsigned EccCubeWriter = 3;
  localparam int unsigned EccCubeLoader = 4;
  localparam int unsigned EccLaneFirst = 5;
  localparam int unsigned EccPacketizer = 9;
  localparam int unsigned EccRateAllocFirst = 10;

  // coefficients clipped by the cube writer in one clock, two per level
  localparam int unsigned SaturatedCountWidth = 3;
  typedef logic [SaturatedCountWidth-1:0] saturated_count_t;

  // stripe drops that ingest logs
  typedef enum logic [7:0] {
    IngestLogNone = 8'd0,
    IngestLogNoBuffer = 8'd1,
    IngestLogOverflow = 8'd2
  } ingest_log_e;

  typedef struct packed {
    logic valid;
    tag_t tag;
    logic lpddr_error;
    logic saturated;
  } coef_done_t;

  // cube dispatch to a lane
  typedef struct packed {
    tag_t tag;
    logic [CubeWidth-1:0] cube;
    logic [LaneWidth-1:0] lane;
    logic [AxiAddrWidth-1:0] coef_addr;
    logic [AxiAddrWidth-1:0] slot_addr;
    logic [LengthWidth-1:0] slot_bytes;
    mode_e mode;
    logic [LengthWidth-1:0] cap_bytes;
    logic [PlaneWidth-1:0] quality_plane;
    weight_t weight;
  } cube_job_t;

  // the packetizer's look-up of a cube's priority in its stripe's bank
  typedef struct packed {
    tag_t tag;
    logic [CubeWidth-1:0] cube;
  } weight_query_t;

  // loader writes into a lane's idle buffer
  typedef enum logic [1:0] {
    FillLeaf = 2'd0,
    FillOctree = 2'd1,
    FillDone = 2'd2
  } fill_kind_e;

  typedef struct packed {
    logic valid;
    fill_kind_e kind;
    logic we;
    logic [LeafAddrWidth-1:0] addr;
    logic [LeafWordWidth-1:0] data;
  } fill_req_t;

  typedef struct packed {
    logic [LeafWordWidth-1:0] rdata;
    logic uncorrectable;
    logic buffer_free;
  } fill_rsp_t;

  typedef struct packed {
    cube_job_t job;
    logic [InitialSets*PlaneWidth-1:0] roots;
    logic [PlaneWidth-1:0] top_planes;
    logic lpddr_error;
  } loaded_cube_t;

  // sequencer to coder
  typedef enum logic [1:0] {
    DecContext = 2'd0,
    DecBypass = 2'd1,
    DecPassEnd = 2'd2,
    DecCubeEnd = 2'd3
  } dec_kind_e;

  typedef struct packed {
    dec_kind_e kind;
    logic bit_value;
    logic [AcContextWidth-1:0] context_index;
    logic new_significant;
    logic refine_one;
    logic [SubbandWidth-1:0] subband;
    logic [PlaneWidth-1:0] plane;
  } decision_t;

  // lane completion
  typedef struct packed {
    tag_t tag;
    logic [CubeWidth-1:0] cube;
    logic [LengthWidth-1:0] stream_bytes;
    logic [PlaneWidth-1:0] top_planes;
    logic slot_overflow;
    logic lpddr_error;
    logic ecc_error;
  } cube_done_t;

  // hull records to the rate allocator
  localparam int unsigned HullDistortionWidth = 64;
  localparam int unsigned SlopeBins = 768;
  localparam int unsigned BinWidth = 10;
  localparam int unsigned SlopeOffset = 256;

  typedef struct packed {
    tag_t tag;
    logic header;
    logic last;
    logic [LengthWidth-1:0] length;
    logic [HullDistortionWidth-1:0] distortion;
    weight_t weight;
  } hull_beat_t;

  typedef struct packed {
    logic [BinWidth-1:0] threshold;
    logic [LengthWidth-1:0] leftover;
    logic over_budget;
  } alloc_result_t;

  // AXI4 channels
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    axi_b_t b;
    logic b_valid;
    logic ar_ready;
    axi_r_t r;
    logic r_valid;
  } axi_rsp_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  // AXI4-Stream sensor input
  typedef struct packed {
    logic [StreamDataWidth-1:0] tdata;
    logic tlast;
    logic tuser;
    logic tvalid;
  } axis_req_t;

  typedef struct packed {logic tready;} axis_rsp_t;

  // APB4
  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [ApbDataWidth-1:0] prdata;
    logic pslverr;
  } apb_rsp_t;

  // lpddr port client identifiers
  typedef enum logic [1:0] {
    ClientCubeWriter = 2'd0,
    ClientStreamWriter = 2'd1,
    ClientCubeLoader = 2'd2,
    ClientPacketizer = 2'd3
  } lpddr_client_e;

  // geometry helpers
  function automatic int unsigned level_bands(input int unsigned bands, input int unsigned level);
    return bands >> (level - 1);
  endfunction

  function automatic logic [PlaneWidth-1:0] plane_count(input logic [MagWidth-1:0] magnitude);
    logic [PlaneWidth-1:0] count;
    count = '0;
    for (int unsigned bit_index = 0; bit_index < MagWidth; bit_index++) begin
      if (magnitude[bit_index]) count = PlaneWidth'(bit_index + 1);
    end
    return count;
  endfunction

endpackage
