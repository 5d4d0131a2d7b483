module tb_abort_monitor
  import lmj_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int unsigned LpddrReadBound  = 4,
    parameter int unsigned LpddrWriteBound = 4,
    parameter int unsigned MassWriteBound  = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input longint unsigned cycle_i,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i,
    input axi_req_t lpddr_req_i,
    input axi_rsp_t lpddr_rsp_i,
    input axi_req_t mass_req_i,
    input axi_rsp_t mass_rsp_i
);

  localparam int Channels = 3;
  localparam int LpddrRead = 0;
  localparam int LpddrWrite = 1;
  localparam int MassWrite = 2;
  localparam int Masters = 2;
  localparam int Lpddr = 0;
  localparam int Mass = 1;
  localparam int unsigned MessageLimit = 20;

  typedef struct {
    int channel;
    longint unsigned clock;
    logic [31:0] address;
    logic [AxiIdWidth-1:0] id;
  } burst_start_t;

  // bursts of each master since reset, for the completion check at the drain
  typedef struct {
    int unsigned write_bursts;
    int unsigned write_beats_due;
    int unsigned write_beats;
    int unsigned write_lasts;
    int unsigned write_responses;
    int unsigned read_bursts;
    int unsigned read_beats_due;
    int unsigned read_beats;
    int unsigned read_lasts;
  } traffic_t;

  // window from an ABORT write to the first START written after the drain was seen
  bit window_open = 1'b0;
  bit drained = 1'b0;
  longint unsigned abort_clock = 0;
  longint unsigned drain_clock = 0;
  int unsigned started[Channels] = '{0, 0, 0};
  bit exceeded[Channels] = '{1'b0, 1'b0, 1'b0};
  burst_start_t starts[$];
  int unsigned messages = 0;
  traffic_t traffic[Masters];

  // counters read by the tests
  int unsigned windows = 0;
  int unsigned drains = 0;

  bit armed = 0;
  always @(posedge clk_i) if (!rst_ni) armed <= 1'b1;

  function automatic string channel_name(input int channel);
    case (channel)
      LpddrRead: return "LPDDR master, read address (AR)";
      LpddrWrite: return "LPDDR master, write address (AW)";
      default: return "mass-memory master, write address (AW)";
    endcase
  endfunction

  function automatic int unsigned bound(input int channel);
    case (channel)
      LpddrRead: return LpddrReadBound;
      LpddrWrite: return LpddrWriteBound;
      default: return MassWriteBound;
    endcase
  endfunction

  function automatic void fail(input string what);
    $error("abort monitor: %s", what);
    tb_check(1'b0, {"abort monitor: ", what});
  endfunction

  // every burst of the channel since the ABORT, one line each
  function automatic void list_starts(input int channel);
    foreach (starts[index]) begin
      if (starts[index].channel == channel) begin
        $display("abort monitor:   clock %0d, address %08x, ID %0x", starts[index].clock,
                 starts[index].address, starts[index].id);
      end
    end
  endfunction

  function automatic void burst_started(input int channel, input logic [31:0] address,
                                        input logic [AxiIdWidth-1:0] id);
    string name;
    int unsigned limit;
    if (!window_open) return;
    name  = channel_name(channel);
    limit = bound(channel);
    starts.push_back('{channel, cycle_i, address, id});
    started[channel]++;
    if (drained) begin
      if (messages++ < MessageLimit) begin
        fail($sformatf(
             "%s: burst at clock %0d (address %08x, ID %0x) after STATUS bit 2 was read as 1 at clock %0d, ABORT at clock %0d",
             name,
             cycle_i,
             address,
             id,
             drain_clock,
             abort_clock
             ));
      end
    end else if (started[channel] > limit) begin
      if (!exceeded[channel]) begin
        exceeded[channel] = 1'b1;
        fail($sformatf(
             "%s: %0d bursts started after the ABORT write completed at clock %0d, bound %0d",
             name,
             started[channel],
             abort_clock,
             limit
             ));
        list_starts(channel);
      end else if (messages++ < MessageLimit) begin
        $display("abort monitor: %s: burst %0d at clock %0d, address %08x, ID %0x, bound %0d",
                 name, started[channel], cycle_i, address, id, limit);
      end
    end
  endfunction

  function automatic void count_traffic(input int master, input axi_req_t req, input axi_rsp_t rsp);
    if (req.aw_valid && rsp.aw_ready) begin
      traffic[master].write_bursts++;
      traffic[master].write_beats_due += int'(req.aw.len) + 1;
    end
    if (req.w_valid && rsp.w_ready) begin
      traffic[master].write_beats++;
      if (req.w.last) traffic[master].write_lasts++;
    end
    if (rsp.b_valid && req.b_ready) traffic[master].write_responses++;
    if (req.ar_valid && rsp.ar_ready) begin
      traffic[master].read_bursts++;
      traffic[master].read_beats_due += int'(req.ar.len) + 1;
    end
    if (rsp.r_valid && req.r_ready) begin
      traffic[master].read_beats++;
      if (rsp.r.last) traffic[master].read_lasts++;
    end
  endfunction

  // nothing in flight on the master once STATUS bit 2 is read as 1
  function automatic void check_complete(input int master, input string name);
    traffic_t t;
    bit complete;
    t = traffic[master];
    complete = t.write_beats == t.write_beats_due && t.write_lasts == t.write_bursts &&
        t.write_responses == t.write_bursts && t.read_beats == t.read_beats_due &&
        t.read_lasts == t.read_bursts;
    if (!complete) begin
      fail($sformatf(
           "%s: bursts in flight when STATUS bit 2 was read as 1 at clock %0d: %0d write bursts with %0d of %0d W beats, %0d WLAST and %0d responses, %0d read bursts with %0d of %0d R beats and %0d RLAST",
           name,
           cycle_i,
           t.write_bursts,
           t.write_beats,
           t.write_beats_due,
           t.write_lasts,
           t.write_responses,
           t.read_bursts,
           t.read_beats,
           t.read_beats_due,
           t.read_lasts
           ));
    end else begin
      tb_check(1'b1, "");
    end
  endfunction

  function automatic void open_window();
    window_open = 1'b1;
    drained = 1'b0;
    abort_clock = cycle_i;
    started = '{0, 0, 0};
    exceeded = '{1'b0, 1'b0, 1'b0};
    starts.delete();
    messages = 0;
    windows++;
    $display("abort monitor: ABORT written, completed at clock %0d", cycle_i);
  endfunction

  function automatic void drain_seen();
    drained = 1'b1;
    drain_clock = cycle_i;
    drains++;
    $display(
        "abort monitor: STATUS bit 2 read as 1 at clock %0d, %0d clocks after the ABORT; bursts started: LPDDR AR %0d (bound %0d), LPDDR AW %0d (bound %0d), mass-memory AW %0d (bound %0d)",
        cycle_i, cycle_i - abort_clock, started[LpddrRead], LpddrReadBound, started[LpddrWrite],
        LpddrWriteBound, started[MassWrite], MassWriteBound);
    for (int channel = 0; channel < Channels; channel++) begin
      if (!exceeded[channel]) tb_check(1'b1, "");
    end
    check_complete(Lpddr, "LPDDR master");
    check_complete(Mass, "mass-memory master");
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (window_open)
        $display("abort monitor: reset ends the window of the ABORT at clock %0d", abort_clock);
      window_open = 1'b0;
      drained = 1'b0;
      traffic[Lpddr] = '{default: 0};
      traffic[Mass] = '{default: 0};
    end else if (armed) begin
      bit apb_done;
      bit ctrl_write;

      // handshakes of this edge come before the APB transfer that completes in it, so a burst
      // accepted in the edge that completes the ABORT write is not counted against the bound
      if (lpddr_req_i.ar_valid && lpddr_rsp_i.ar_ready) begin
        burst_started(LpddrRead, lpddr_req_i.ar.addr, lpddr_req_i.ar.id);
      end
      if (lpddr_req_i.aw_valid && lpddr_rsp_i.aw_ready) begin
        burst_started(LpddrWrite, lpddr_req_i.aw.addr, lpddr_req_i.aw.id);
      end
      if (mass_req_i.aw_valid && mass_rsp_i.aw_ready) begin
        burst_started(MassWrite, mass_req_i.aw.addr, mass_req_i.aw.id);
      end
      count_traffic(Lpddr, lpddr_req_i, lpddr_rsp_i);
      count_traffic(Mass, mass_req_i, mass_rsp_i);

      // ABORT, START and STATUS at the APB port
      apb_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && !apb_rsp_i.pslverr;
      ctrl_write = apb_done && apb_req_i.pwrite && apb_req_i.paddr == RegCtrl && apb_req_i.pstrb[0];
      if (ctrl_write && apb_req_i.pwdata[1]) begin
        if (!window_open) open_window();
        else
          $display(
              "abort monitor: ABORT at clock %0d inside the window of the ABORT at clock %0d",
              cycle_i,
              abort_clock
          );
      end else if (ctrl_write && apb_req_i.pwdata[0] && window_open) begin
        // START is refused while the abort drains, so only a START after the drain ends the window
        if (drained) begin
          $display("abort monitor: START at clock %0d ends the window of the ABORT at clock %0d",
                   cycle_i, abort_clock);
          window_open = 1'b0;
        end
      end
      if (apb_done && !apb_req_i.pwrite && apb_req_i.paddr == RegStatus &&
          apb_rsp_i.prdata[StatusEngineIdle] && window_open && !drained) begin
        drain_seen();
      end
    end
  end

endmodule
