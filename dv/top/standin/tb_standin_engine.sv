// Behavioural stand-in with the engine's ports, used only to check the testbench
// itself: it codes each stripe with the reference model and moves the packets over
// both buses, so it proves the harness, never the design.
module tb_standin_engine
  import lmj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input axis_req_t sensor_req_i,
    output axis_rsp_t sensor_rsp_o,
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t lpddr_req_o,
    input axi_rsp_t lpddr_rsp_i,
    output axi_req_t mass_req_o,
    input axi_rsp_t mass_rsp_i,
    output logic irq_o
);

  import "DPI-C" function void sb_job(
    input int bands,
    input int mode,
    input int quality,
    input int cap,
    input int budget,
    input int job_id,
    input int slot_bytes
  );
  import "DPI-C" function void sb_sample(
    input int line,
    input int band,
    input int pixel,
    input int value
  );
  import "DPI-C" function int sb_code(
    input int stripe,
    input int last
  );
  import "DPI-C" function int sb_packet_length(input int packet);
  import "DPI-C" function void sb_packet_word(
    input int packet,
    input int word,
    output bit [127:0] data
  );
  import "DPI-C" function void sb_descriptor(
    input int packet,
    input int unsigned ring_offset,
    input int error,
    output bit [127:0] data
  );

  logic [1:0] sync;
  logic rst_n;

  // registers
  logic [31:0] job_bands, job_mode, job_stripes, job_budget, job_id;
  logic [31:0] coef_base, stream_base, slot_bytes, dring_base, dring_size, dring_wr, dring_rd;
  logic [31:0] desc_base, desc_count, desc_cons, irq_status, irq_enable, error_log, idle_timeout;
  logic [31:0] stat_discarded, stat_packets, stat_bus_errors;
  logic [15:0] desc_prod;
  logic refused, job_error;

  // job context copied at START
  int ctx_bands, ctx_stripes;
  bit armed, ingest_active;
  int line, band, pixel;
  int stripe_queue[$];
  bit packing;

  // packer events for the register block
  bit event_published, event_job_done, event_bus_error, event_desc_error;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync <= '0;
    else sync <= {sync[0], 1'b1};
  end
  assign rst_n = sync[1];

  assign sensor_rsp_o.tready = rst_n;
  assign irq_o = |(irq_status & irq_enable);

  function automatic bit power_of_two(input logic [31:0] value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  function automatic bit job_valid();
    return job_bands[8:0] >= 16 && job_bands[8:0] <= 256 && job_bands[3:0] == 0 &&
        !job_mode[4] && job_mode[1:0] != 2'd3 &&
        (job_mode[1:0] != 2'd0 || slot_bytes >= 409600) && power_of_two(dring_size) &&
        power_of_two(desc_count) && job_stripes[15:0] != 0;
  endfunction

  // registers and ingest
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      apb_rsp_o <= '0;
      job_bands <= 16;
      job_mode <= 32'h0008_0000;
      job_stripes <= 1;
      {job_budget, job_id, coef_base, stream_base, dring_base, dring_rd, desc_base} <= '0;
      slot_bytes <= 32'h10000;
      dring_size <= 32'h10_0000;
      desc_count <= 64;
      {desc_cons, irq_status, irq_enable, error_log, idle_timeout} <= '0;
      {stat_discarded, stat_packets, stat_bus_errors} <= '0;
      {refused, job_error, armed, ingest_active} <= '0;
      {line, band, pixel} <= '0;
      stripe_queue.delete();
    end else begin
      logic [31:0] data;
      bit error;
      apb_rsp_o.pready <= 1'b0;
      if (apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready) begin
        data  = '0;
        error = 1'b0;
        if (apb_req_i.pwrite) begin
          case (apb_req_i.paddr)
            12'h008: begin
              if (apb_req_i.pwdata[0]) begin
                if (!ingest_active && !armed && job_valid()) begin
                  armed <= 1'b1;
                  refused <= 1'b0;
                  job_error <= 1'b0;
                  ctx_bands   = int'(job_bands[8:0]);
                  ctx_stripes = int'(job_stripes[15:0]);
                  sb_job(ctx_bands, int'(job_mode[1:0]), int'(job_mode[12:8]),
                         int'(job_mode[23:16]), int'(job_budget), int'(job_id[7:0]),
                         int'(slot_bytes));
                end else begin
                  refused <= 1'b1;
                  irq_status[5] <= 1'b1;
                  error_log <= {job_id[7:0], 16'h0, 8'd6};
                end
              end
            end
            12'h010: job_bands <= {23'h0, apb_req_i.pwdata[8:0]};
            12'h014: job_mode <= apb_req_i.pwdata & 32'h00FF_1F13;
            12'h018: job_stripes <= {16'h0, apb_req_i.pwdata[15:0]};
            12'h01C: job_budget <= apb_req_i.pwdata;
            12'h020: job_id <= {24'h0, apb_req_i.pwdata[7:0]};
            12'h024: coef_base <= apb_req_i.pwdata;
            12'h028: stream_base <= apb_req_i.pwdata;
            12'h02C: slot_bytes <= apb_req_i.pwdata;
            12'h030: dring_base <= apb_req_i.pwdata;
            12'h034: dring_size <= apb_req_i.pwdata;
            12'h03C: dring_rd <= apb_req_i.pwdata;
            12'h040: desc_base <= apb_req_i.pwdata;
            12'h044: desc_count <= apb_req_i.pwdata;
            12'h04C: desc_cons <= {16'h0, apb_req_i.pwdata[15:0]};
            12'h050: irq_status <= irq_status & ~apb_req_i.pwdata;
            12'h054: irq_enable <= apb_req_i.pwdata & 32'h3F;
            12'h05C: idle_timeout <= apb_req_i.pwdata;
            default: error = 1'b1;
          endcase
        end else begin
          case (apb_req_i.paddr)
            12'h000: data = 32'h4C4D_0001;
            12'h004: data = 32'h0001_0000;
            12'h008: data = 0;
            12'h00C: begin
              data[0] = armed || ingest_active || packing || stripe_queue.size() != 0;
              data[1] = !ingest_active;
              data[2] = !(armed || ingest_active || packing || stripe_queue.size() != 0);
              data[3] = refused;
              data[4] = job_error;
            end
            12'h010: data = job_bands;
            12'h014: data = job_mode;
            12'h018: data = job_stripes;
            12'h01C: data = job_budget;
            12'h020: data = job_id;
            12'h024: data = coef_base;
            12'h028: data = stream_base;
            12'h02C: data = slot_bytes;
            12'h030: data = dring_base;
            12'h034: data = dring_size;
            12'h038: data = dring_wr;
            12'h03C: data = dring_rd;
            12'h040: data = desc_base;
            12'h044: data = desc_count;
            12'h048: data = 32'(desc_prod);
            12'h04C: data = desc_cons;
            12'h050: data = irq_status;
            12'h054: data = irq_enable;
            12'h058: data = error_log;
            12'h05C: data = idle_timeout;
            12'h060: data = stat_discarded;
            12'h064, 12'h068, 12'h074, 12'h078: data = 0;
            12'h06C: data = stat_packets;
            12'h070: data = stat_bus_errors;
            default: error = 1'b1;
          endcase
        end
        apb_rsp_o.pready  <= 1'b1;
        apb_rsp_o.prdata  <= data;
        apb_rsp_o.pslverr <= error;
      end

      // packer events
      if (event_published) begin
        irq_status[0] <= 1'b1;
        stat_packets  <= stat_packets + 1;
        event_published = 1'b0;
      end
      if (event_job_done) begin
        irq_status[1] <= 1'b1;
        event_job_done = 1'b0;
      end
      if (event_bus_error) begin
        stat_bus_errors <= stat_bus_errors + 1;
        error_log <= {job_id[7:0], 16'h0, 8'd4};
        event_bus_error = 1'b0;
      end
      if (event_desc_error) begin
        stat_bus_errors <= stat_bus_errors + 1;
        error_log <= {job_id[7:0], 16'h0, 8'd5};
        irq_status[2] <= 1'b1;
        job_error <= 1'b1;
        event_desc_error = 1'b0;
      end

      // ingest, without line faults
      if (sensor_req_i.tvalid) begin
        if (armed && sensor_req_i.tuser) begin
          armed <= 1'b0;
          ingest_active <= 1'b1;
          sb_sample(0, 0, 0, int'(sensor_req_i.tdata[13:0]));
          line  <= 0;
          band  <= 0;
          pixel <= 1;
        end else if (ingest_active) begin
          sb_sample(line % 32, band, pixel, int'(sensor_req_i.tdata[13:0]));
          if (sensor_req_i.tlast) begin
            pixel <= 0;
            if (band + 1 == ctx_bands) begin
              band <= 0;
              line <= line + 1;
              if ((line + 1) % 32 == 0) begin
                stripe_queue.push_back((line + 1) / 32 - 1);
                if (line + 1 == 32 * ctx_stripes) ingest_active <= 1'b0;
              end
            end else begin
              band <= band + 1;
            end
          end else begin
            pixel <= pixel + 1;
          end
        end else begin
          stat_discarded <= stat_discarded + 1;
        end
      end
    end
  end

  tb_standin_master u_lpddr (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .req_o (lpddr_req_o),
      .rsp_i (lpddr_rsp_i)
  );

  tb_standin_master u_mass (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .req_o (mass_req_o),
      .rsp_i (mass_rsp_i)
  );

  // packer: one packet at a time through an LPDDR slot and into the rings
  initial begin
    desc_prod = '0;
    dring_wr  = '0;
    packing   = 1'b0;
    forever begin
      int stripe;
      int packets;
      bit stop;
      @(posedge clk_i);
      if (!rst_n) begin
        desc_prod = '0;
        dring_wr  = '0;
        packing   = 1'b0;
        continue;
      end
      if (stripe_queue.size() == 0 || job_error) continue;
      packing = 1'b1;
      stripe = stripe_queue.pop_front();
      packets = sb_code(stripe, int'(stripe + 1 == ctx_stripes));
      stop = 1'b0;
      for (int packet = 0; packet < packets && !stop; packet++) begin
        int unsigned length;
        int unsigned slot;
        logic [1:0] resp;
        bit error;
        length = sb_packet_length(packet);
        slot   = stream_base + (256 * (stripe % 2) + packet) * slot_bytes + 1024;

        // first 256 bytes through LPDDR and back
        for (int word = 0; word < 16; word++) begin
          bit [127:0] value;
          sb_packet_word(packet, word, value);
          u_lpddr.buffer[word] = value;
        end
        u_lpddr.write_burst(slot, 16, resp);
        if (!rst_n) break;
        u_lpddr.read_burst(slot, 16, resp);
        if (!rst_n) break;
        for (int word = 0; word < 16 && 16 * word < length; word++) begin
          bit [127:0] want;
          sb_packet_word(packet, word, want);
          if (u_lpddr.buffer[word] != want) $error("%m: LPDDR round trip differs");
        end

        while (rst_n && (dring_size - (dring_wr - dring_rd) < length ||
               desc_count - 32'(desc_prod - desc_cons[15:0]) < 1))
        @(posedge clk_i);
        if (!rst_n) break;

        error = 1'b0;
        for (int unsigned word = 0; word < length / 16;) begin
          int unsigned offset;
          int beats;
          offset = (dring_wr + 16 * word) & (dring_size - 1);
          beats  = 0;
          while (word + beats < length / 16 && beats < 16 &&
                 (beats == 0 || ((offset + 16 * beats) % 4096 != 0 && offset + 16 * beats < dring_size))) begin
            bit [127:0] value;
            sb_packet_word(packet, int'(word) + beats, value);
            u_mass.buffer[beats] = value;
            beats++;
          end
          u_mass.write_burst(dring_base + offset, beats, resp);
          if (resp == 2'b11) break;
          if (resp != AxiRespOkay) begin
            error = 1'b1;
            event_bus_error = 1'b1;
          end
          word += beats;
        end
        if (!rst_n) break;

        begin
          bit [127:0] value;
          sb_descriptor(packet, dring_wr, int'(error), value);
          u_mass.buffer[0] = value;
        end
        u_mass.write_burst(desc_base + 16 * (32'(desc_prod) & (desc_count - 1)), 1, resp);
        if (!rst_n) break;
        if (resp != AxiRespOkay) begin
          event_desc_error = 1'b1;
          stop = 1'b1;
        end else begin
          desc_prod = desc_prod + 1;
          dring_wr = dring_wr + length;
          event_published = 1'b1;
          if (packet + 1 == packets && stripe + 1 == ctx_stripes) event_job_done = 1'b1;
        end
      end
      packing = 1'b0;
    end
  end

endmodule
