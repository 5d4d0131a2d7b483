package lmj_ctrl_pkg;

  import lmj_pkg::*;

  typedef logic [ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [ApbDataWidth-1:0] reg_data_t;

  // register offsets
  localparam reg_addr_t AddrId = 12'h000;
  localparam reg_addr_t AddrVersion = 12'h004;
  localparam reg_addr_t AddrCtrl = 12'h008;
  localparam reg_addr_t AddrStatus = 12'h00c;
  localparam reg_addr_t AddrJobBands = 12'h010;
  localparam reg_addr_t AddrJobMode = 12'h014;
  localparam reg_addr_t AddrJobStripes = 12'h018;
  localparam reg_addr_t AddrJobBudget = 12'h01c;
  localparam reg_addr_t AddrJobId = 12'h020;
  localparam reg_addr_t AddrCoefBase = 12'h024;
  localparam reg_addr_t AddrStreamBase = 12'h028;
  localparam reg_addr_t AddrSlotBytes = 12'h02c;
  localparam reg_addr_t AddrDringBase = 12'h030;
  localparam reg_addr_t AddrDringSize = 12'h034;
  localparam reg_addr_t AddrDringWr = 12'h038;
  localparam reg_addr_t AddrDringRd = 12'h03c;
  localparam reg_addr_t AddrDescBase = 12'h040;
  localparam reg_addr_t AddrDescCount = 12'h044;
  localparam reg_addr_t AddrDescProd = 12'h048;
  localparam reg_addr_t AddrDescCons = 12'h04c;
  localparam reg_addr_t AddrIrqStatus = 12'h050;
  localparam reg_addr_t AddrIrqEnable = 12'h054;
  localparam reg_addr_t AddrErrorLog = 12'h058;
  localparam reg_addr_t AddrIdleTimeout = 12'h05c;
  localparam reg_addr_t AddrStatFirst = 12'h060;
  localparam reg_addr_t AddrStatLast = 12'h0a4;
  localparam reg_addr_t AddrBadpixIndex = 12'h0a8;
  localparam reg_addr_t AddrBadpixData = 12'h0ac;
  // CUBE_PRIORITY_0 to CUBE_PRIORITY_15, one per segment, job registers
  localparam reg_addr_t AddrWeightFirst = 12'h0b0;
  localparam reg_addr_t AddrWeightLast = 12'h0ec;

  localparam reg_data_t Version = 32'h0001_0000;

  // stored bits of the read-write registers
  localparam reg_data_t MaskJobBands = 32'h0000_01ff;
  localparam reg_data_t MaskJobMode = 32'h01ff_1f13;
  localparam reg_data_t MaskJobStripes = 32'h0000_ffff;
  localparam reg_data_t MaskJobId = 32'h0000_00ff;
  localparam reg_data_t MaskPage = 32'hffff_f000;
  localparam reg_data_t MaskWord = 32'hffff_fff0;
  localparam reg_data_t MaskDescIndex = 32'h0000_ffff;
  localparam reg_data_t MaskBadpixIndex = 32'h0000_0fff;

  // reset values
  localparam reg_data_t ResetJobBands = 32'd16;
  localparam reg_data_t ResetJobMode = 32'h0008_0000;
  localparam reg_data_t ResetJobStripes = 32'd1;
  localparam reg_data_t ResetSlotBytes = 32'h0001_0000;
  localparam reg_data_t ResetDringSize = 32'h0010_0000;
  localparam reg_data_t ResetDescCount = 32'd64;

  // start checks
  localparam reg_data_t MinSlotBytes = 32'd4096;
  localparam reg_data_t LosslessSlotBytes = 32'd409_600;
  localparam reg_data_t MinDringSize = 32'd4096;
  localparam reg_data_t MinDescCount = 32'd2;
  localparam reg_data_t MaxDescCount = 32'd32768;
  localparam int unsigned MaxBands = 256;

  // interrupt causes
  localparam int unsigned IrqCauses = 6;
  localparam int unsigned IrqPublished = 0;
  localparam int unsigned IrqJobDone = 1;
  localparam int unsigned IrqJobError = 2;
  localparam int unsigned IrqDropped = 3;
  localparam int unsigned IrqEcc = 4;
  localparam int unsigned IrqRefused = 5;

  typedef logic [IrqCauses-1:0] irq_t;

  // error log reasons
  typedef enum logic [7:0] {
    ReasonNone = 8'd0,
    ReasonNoBuffer = 8'd1,
    ReasonOverflow = 8'd2,
    ReasonLpddr = 8'd3,
    ReasonPacket = 8'd4,
    ReasonDescriptor = 8'd5,
    ReasonRefused = 8'd6,
    ReasonAborted = 8'd7,
    ReasonEcc = 8'd8,
    ReasonLossless97 = 8'd9,
    ReasonRingShort = 8'd10
  } reason_e;

  typedef struct packed {
    logic [JobWidth-1:0] job;
    logic [StripeNumWidth-1:0] stripe;
    reason_e reason;
  } error_log_t;

  // statistics counters in register order
  localparam int unsigned Stats = 18;
  localparam int unsigned StatDiscarded = 0;
  localparam int unsigned StatFilled = 1;
  localparam int unsigned StatDropped = 2;
  localparam int unsigned StatPackets = 3;
  localparam int unsigned StatBusErrors = 4;
  localparam int unsigned StatEccCorrected = 5;
  localparam int unsigned StatEccUncorrected = 6;
  localparam int unsigned StatSamples = 7;
  localparam int unsigned StatBandLines = 8;
  localparam int unsigned StatStripes = 9;
  localparam int unsigned StatCubes = 10;
  localparam int unsigned StatBytes = 11;
  localparam int unsigned StatLpddrErrors = 12;
  localparam int unsigned StatMassErrors = 13;
  localparam int unsigned StatTruncated = 14;
  localparam int unsigned StatOverlong = 15;
  localparam int unsigned StatSaturated = 16;
  localparam int unsigned StatReplaced = 17;

  typedef logic [Stats-1:0][ApbDataWidth-1:0] stats_t;

  // status bits
  typedef struct packed {
    logic job_error;
    logic refused;
    logic engine_idle;
    logic ingest_idle;
    logic job_active;
  } status_t;

  // programmed registers
  typedef struct packed {
    logic [BandCountWidth-1:0] bands;
    logic badpix;
    logic [7:0] cube_cap;
    logic [PlaneWidth-1:0] quality_plane;
    logic filter;
    logic [1:0] mode;
    logic [StripeNumWidth-1:0] stripes;
    reg_data_t budget;
    logic [JobWidth-1:0] job_id;
    weight_table_t weights;
    reg_data_t coef_base;
    reg_data_t stream_base;
    reg_data_t slot_bytes;
    reg_data_t dring_base;
    reg_data_t dring_size;
    reg_data_t dring_rd;
    reg_data_t desc_base;
    reg_data_t desc_count;
    logic [15:0] desc_cons;
    irq_t irq_enable;
    reg_data_t idle_timeout;
  } regs_t;

  // values that software reads but never writes
  typedef struct packed {
    status_t status;
    reg_data_t dring_wr;
    logic [15:0] desc_prod;
    error_log_t error_log;
    stats_t stats;
  } observed_t;

endpackage
