module lmj_apb_regs #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type apb_req_t = lmj_pkg::apb_req_t,
    parameter type apb_rsp_t = lmj_pkg::apb_rsp_t,
    parameter type map_req_t = lmj_pkg::map_req_t,
    parameter type map_rsp_t = lmj_pkg::map_rsp_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  apb_req_t                apb_req_i,
    output apb_rsp_t                apb_rsp_o,
    input  lmj_ctrl_pkg::observed_t observed_i,
    input  lmj_ctrl_pkg::irq_t      irq_set_i,
    output lmj_ctrl_pkg::regs_t     regs_o,
    output lmj_ctrl_pkg::irq_t      irq_status_o,
    output logic                    start_o,
    output logic                    abort_o,
    output map_req_t                map_req_o,
    input  map_rsp_t                map_rsp_i
);

  import lmj_pkg::*;
  import lmj_ctrl_pkg::*;

  localparam reg_data_t EngineId = Cfg.engine_id;
  localparam int unsigned RegWords = 32'(AddrWeightLast) / 4 + 1;
  localparam int unsigned WeightWordFirst = 32'(AddrWeightFirst) / 4;

  // read-write storage
  reg_data_t job_bands_q;
  reg_data_t job_mode_q;
  reg_data_t job_stripes_q;
  reg_data_t job_budget_q;
  reg_data_t job_id_q;
  reg_data_t coef_base_q;
  reg_data_t stream_base_q;
  reg_data_t slot_bytes_q;
  reg_data_t dring_base_q;
  reg_data_t dring_size_q;
  reg_data_t dring_rd_q;
  reg_data_t desc_base_q;
  reg_data_t desc_count_q;
  reg_data_t desc_cons_q;
  reg_data_t irq_enable_q;
  reg_data_t idle_timeout_q;
  logic [MapAddrWidth-1:0] badpix_index_q;
  weight_table_t weights_q;
  irq_t irq_status_q;

  // one wait state, the access is decoded in its first clock
  logic access;
  logic ready_q;
  logic error_q;
  reg_data_t rdata_q;
  reg_data_t byte_mask;
  reg_addr_t addr;
  map_req_t map_req_q;
  logic map_done;

  assign access = apb_req_i.psel && apb_req_i.penable && !ready_q && !map_req_q.valid;
  assign addr   = apb_req_i.paddr;

  always_comb begin
    for (int unsigned lane = 0; lane < ApbDataWidth / 8; lane++) begin
      byte_mask[8*lane+:8] = {8{apb_req_i.pstrb[lane]}};
    end
  end

  function automatic reg_data_t merge(input reg_data_t old_value, input reg_data_t new_value,
                                      input reg_data_t strobe_mask, input reg_data_t field_mask);
    reg_data_t write_mask;
    write_mask = strobe_mask & field_mask;
    return (old_value & ~write_mask) | (new_value & write_mask);
  endfunction

  // decode
  logic known;
  logic writable;
  reg_data_t read_value;

  always_comb begin
    known = 1'b1;
    writable = 1'b1;
    read_value = '0;
    case (addr)
      AddrId: begin
        writable   = 1'b0;
        read_value = EngineId;
      end
      AddrVersion: begin
        writable   = 1'b0;
        read_value = Version;
      end
      AddrCtrl: read_value = '0;
      AddrStatus: begin
        writable   = 1'b0;
        read_value = reg_data_t'(observed_i.status);
      end
      AddrJobBands: read_value = job_bands_q;
      AddrJobMode: read_value = job_mode_q;
      AddrJobStripes: read_value = job_stripes_q;
      AddrJobBudget: read_value = job_budget_q;
      AddrJobId: read_value = job_id_q;
      AddrCoefBase: read_value = coef_base_q;
      AddrStreamBase: read_value = stream_base_q;
      AddrSlotBytes: read_value = slot_bytes_q;
      AddrDringBase: read_value = dring_base_q;
      AddrDringSize: read_value = dring_size_q;
      AddrDringWr: begin
        writable   = 1'b0;
        read_value = observed_i.dring_wr;
      end
      AddrDringRd: read_value = dring_rd_q;
      AddrDescBase: read_value = desc_base_q;
      AddrDescCount: read_value = desc_count_q;
      AddrDescProd: begin
        writable   = 1'b0;
        read_value = reg_data_t'(observed_i.desc_prod);
      end
      AddrDescCons: read_value = desc_cons_q;
      AddrIrqStatus: read_value = reg_data_t'(irq_status_q);
      AddrIrqEnable: read_value = irq_enable_q;
      AddrErrorLog: begin
        writable   = 1'b0;
        read_value = observed_i.error_log;
      end
      AddrIdleTimeout: read_value = idle_timeout_q;
      AddrBadpixIndex: read_value = reg_data_t'(badpix_index_q);
      AddrBadpixData: read_value = '0;
      default: begin
        known = 1'b0;
        writable = 1'b0;
        for (int unsigned stat = 0; stat < Stats; stat++) begin
          if (addr == AddrStatFirst + reg_addr_t'(4 * stat)) begin
            known = 1'b1;
            read_value = observed_i.stats[stat];
          end
        end
        for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
          if (addr == AddrWeightFirst + reg_addr_t'(4 * segment)) begin
            known = 1'b1;
            writable = 1'b1;
            read_value = weights_q[segment];
          end
        end
      end
    endcase
  end

  // the bad-pixel map is reached only while the engine is idle
  logic map_refused;
  logic map_start;
  logic write_ok;
  logic write_error;

  assign map_refused = ((addr == AddrBadpixIndex) || (addr == AddrBadpixData))
                     && !observed_i.status.engine_idle;
  assign map_start = access && (addr == AddrBadpixData) && !map_refused;
  assign map_done = map_req_q.valid && map_rsp_i.done;
  assign write_ok = access && apb_req_i.pwrite && known && writable && !map_refused;
  assign write_error = (apb_req_i.pwrite ? !(known && writable) : !known) || map_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= (access && !map_start) || map_done;
      if (access) begin
        error_q <= write_error;
        rdata_q <= (apb_req_i.pwrite || write_error) ? '0 : read_value;
      end else if (map_done) begin
        rdata_q <= map_req_q.write ? '0 : map_rsp_i.data;
      end
    end
  end

  // A data access holds the bus until the map answers. PSTRB is not looked at, because the
  // map takes whole words.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_req_q <= '0;
    end else if (map_start) begin
      map_req_q.valid <= 1'b1;
      map_req_q.write <= apb_req_i.pwrite;
      map_req_q.index <= badpix_index_q;
      map_req_q.data  <= apb_req_i.pwdata;
    end else if (map_done) begin
      map_req_q.valid <= 1'b0;
    end
  end

  // writes
  logic write_hit[RegWords];
  reg_data_t index_written;

  assign index_written = merge(
      reg_data_t'(badpix_index_q), apb_req_i.pwdata, byte_mask, MaskBadpixIndex
  );

  always_comb begin
    for (int unsigned index = 0; index < RegWords; index++) begin
      write_hit[index] = write_ok && (addr == reg_addr_t'(index * 4));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_bands_q <= ResetJobBands;
      job_mode_q <= ResetJobMode;
      job_stripes_q <= ResetJobStripes;
      job_budget_q <= '0;
      job_id_q <= '0;
      coef_base_q <= '0;
      stream_base_q <= '0;
      slot_bytes_q <= ResetSlotBytes;
      dring_base_q <= '0;
      dring_size_q <= ResetDringSize;
      dring_rd_q <= '0;
      desc_base_q <= '0;
      desc_count_q <= ResetDescCount;
      desc_cons_q <= '0;
      irq_enable_q <= '0;
      idle_timeout_q <= '0;
      badpix_index_q <= '0;
      weights_q <= '0;
    end else begin
      if (write_hit[AddrJobBands/4]) begin
        job_bands_q <= merge(job_bands_q, apb_req_i.pwdata, byte_mask, MaskJobBands);
      end
      if (write_hit[AddrJobMode/4]) begin
        job_mode_q <= merge(job_mode_q, apb_req_i.pwdata, byte_mask, MaskJobMode);
      end
      if (write_hit[AddrJobStripes/4]) begin
        job_stripes_q <= merge(job_stripes_q, apb_req_i.pwdata, byte_mask, MaskJobStripes);
      end
      if (write_hit[AddrJobBudget/4]) begin
        job_budget_q <= merge(job_budget_q, apb_req_i.pwdata, byte_mask, '1);
      end
      if (write_hit[AddrJobId/4]) begin
        job_id_q <= merge(job_id_q, apb_req_i.pwdata, byte_mask, MaskJobId);
      end
      if (write_hit[AddrCoefBase/4]) begin
        coef_base_q <= merge(coef_base_q, apb_req_i.pwdata, byte_mask, MaskPage);
      end
      if (write_hit[AddrStreamBase/4]) begin
        stream_base_q <= merge(stream_base_q, apb_req_i.pwdata, byte_mask, MaskPage);
      end
      if (write_hit[AddrSlotBytes/4]) begin
        slot_bytes_q <= merge(slot_bytes_q, apb_req_i.pwdata, byte_mask, MaskPage);
      end
      if (write_hit[AddrDringBase/4]) begin
        dring_base_q <= merge(dring_base_q, apb_req_i.pwdata, byte_mask, MaskWord);
      end
      if (write_hit[AddrDringSize/4]) begin
        dring_size_q <= merge(dring_size_q, apb_req_i.pwdata, byte_mask, '1);
      end
      if (write_hit[AddrDringRd/4]) begin
        dring_rd_q <= merge(dring_rd_q, apb_req_i.pwdata, byte_mask, '1);
      end
      if (write_hit[AddrDescBase/4]) begin
        desc_base_q <= merge(desc_base_q, apb_req_i.pwdata, byte_mask, MaskWord);
      end
      if (write_hit[AddrDescCount/4]) begin
        desc_count_q <= merge(desc_count_q, apb_req_i.pwdata, byte_mask, '1);
      end
      if (write_hit[AddrDescCons/4]) begin
        desc_cons_q <= merge(desc_cons_q, apb_req_i.pwdata, byte_mask, MaskDescIndex);
      end
      if (write_hit[AddrIrqEnable/4]) begin
        irq_enable_q <=
            merge(irq_enable_q, apb_req_i.pwdata, byte_mask, reg_data_t'({IrqCauses{1'b1}}));
      end
      if (write_hit[AddrIdleTimeout/4]) begin
        idle_timeout_q <= merge(idle_timeout_q, apb_req_i.pwdata, byte_mask, '1);
      end
      if (write_hit[AddrBadpixIndex/4]) begin
        badpix_index_q <= index_written[MapAddrWidth-1:0];
      end else if (map_done) begin
        badpix_index_q <= badpix_index_q + 1'b1;
      end
      for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
        if (write_hit[WeightWordFirst+segment]) begin
          weights_q[segment] <= merge(weights_q[segment], apb_req_i.pwdata, byte_mask, '1);
        end
      end
    end
  end

  // interrupt status, a new cause wins over a clear in the same clock
  irq_t irq_clear;

  assign irq_clear = write_hit[AddrIrqStatus/4] ? irq_t'(apb_req_i.pwdata & byte_mask) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set_i;
    end
  end

  // control pulses
  assign start_o = write_hit[AddrCtrl/4] && apb_req_i.pstrb[0] && apb_req_i.pwdata[0];
  assign abort_o = write_hit[AddrCtrl/4] && apb_req_i.pstrb[0] && apb_req_i.pwdata[1];

  assign apb_rsp_o = '{pready: ready_q, prdata: rdata_q, pslverr: error_q};
  assign map_req_o = map_req_q;

  assign regs_o = '{
          bands: job_bands_q[BandCountWidth-1:0],
          badpix: job_mode_q[24],
          cube_cap: job_mode_q[23:16],
          quality_plane: job_mode_q[12:8],
          filter: job_mode_q[4],
          mode: job_mode_q[1:0],
          stripes: job_stripes_q[StripeNumWidth-1:0],
          budget: job_budget_q,
          job_id: job_id_q[JobWidth-1:0],
          weights: weights_q,
          coef_base: coef_base_q,
          stream_base: stream_base_q,
          slot_bytes: slot_bytes_q,
          dring_base: dring_base_q,
          dring_size: dring_size_q,
          dring_rd: dring_rd_q,
          desc_base: desc_base_q,
          desc_count: desc_count_q,
          desc_cons: desc_cons_q[15:0],
          irq_enable: irq_enable_q[IrqCauses-1:0],
          idle_timeout: idle_timeout_q
      };

  assign irq_status_o = irq_status_q;

  logic unused_bits;
  assign unused_bits = ^{apb_req_i.pprot, job_bands_q[31:BandCountWidth], job_mode_q[31:25],
                         job_mode_q[15:13], job_mode_q[7:5], job_mode_q[3:2],
                         job_stripes_q[31:StripeNumWidth], job_id_q[31:JobWidth],
                         desc_cons_q[31:16], irq_enable_q[31:IrqCauses],
                         index_written[31:MapAddrWidth]};

`ifndef SYNTHESIS
  assert_ready_one_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |=> !apb_rsp_o.pready)
  else $error("pready held for two clocks");

  assert_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("pready outside an access phase");

  assert_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=> $stable(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata}
  ))
  else $error("apb request changed before pready");

  assert_map_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    map_start |-> observed_i.status.engine_idle)
  else $error("map request raised while the engine is busy");

  assert_map_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    map_req_o.valid && !map_rsp_i.done |=> map_req_o.valid && $stable(
      map_req_o
  ))
  else $error("map request changed before done");

  assert_map_done_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_rsp_i.done |-> map_req_o.valid)
  else $error("map done without a request");

  assert_map_ready_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_done |=> apb_rsp_o.pready)
  else $error("map access not completed in the clock after done");

  assert_map_ready_only_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pready && (addr == AddrBadpixData) && !apb_rsp_o.pslverr |-> $past(
      map_done
  ))
  else $error("map data access completed without the map's answer");

  assert_one_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_o |-> write_ok)
  else $error("start without a register write");
`endif

endmodule
