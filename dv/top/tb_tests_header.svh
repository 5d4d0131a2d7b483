  import "DPI-C" function void tb_header_begin(
    input int bands,
    input int stripes,
    input int mode,
    input int quality,
    input int cap,
    input int job_id,
    input int timeout
  );
  import "DPI-C" function int tb_header_step(
    input int unsigned result,
    input bit error,
    output int unsigned address,
    output int unsigned data
  );
  import "DPI-C" function void tb_header_burst(
    input int unsigned address,
    input int unsigned bytes
  );
  import "DPI-C" function void tb_header_end();

  // requests of the software in tb_header_dpi.cpp
  localparam int HeaderRead = 0;
  localparam int HeaderWrite = 1;
  localparam int HeaderWaitIrq = 2;
  localparam int HeaderWait = 3;
  localparam int HeaderSensorStart = 4;
  localparam int HeaderDone = 5;

  bit header_sensor_start = 1'b0;
  bit header_bursts_on = 1'b0;

  // LPDDR bursts against the software's layout
  always @(posedge clk) begin
    if (header_bursts_on && rst_n) begin
      if (lpddr_req.aw_valid && lpddr_rsp.aw_ready) begin
        tb_header_burst(lpddr_req.aw.addr, (int'(lpddr_req.aw.len) + 1) * 16);
      end
      if (lpddr_req.ar_valid && lpddr_rsp.ar_ready) begin
        tb_header_burst(lpddr_req.ar.addr, (int'(lpddr_req.ar.len) + 1) * 16);
      end
    end
  end

  // A job programmed in C++ through the register header. The software's requests are served
  // here, one at a time, by the APB driver, the interrupt line and the sensor model.
  task automatic test_header_job();
    job_t job;
    int request;
    int unsigned address;
    int unsigned data;
    logic [31:0] result;
    bit error;
    longint unsigned deadline;

    job = make_job(0, PatternScene, 16, 2, JobLossless, 23);
    prepare(job);
    tb_ring_reset();
    tb_header_begin(job.bands, job.stripes, job.mode, job.quality, job.cap, job.job_id,
                    int'(job_timeout(job)));
    header_bursts_on = 1'b1;

    fork
      begin
        wait (header_sensor_start);
        u_sensor.rate_permille = 1000;
        u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
      end
    join_none

    result = '0;
    error  = 1'b0;
    do begin
      request = tb_header_step(result, error, address, data);
      result  = '0;
      error   = 1'b0;
      case (request)
        HeaderRead: u_apb.read(address[11:0], result, error);
        HeaderWrite: u_apb.write(address[11:0], data, error);
        HeaderWaitIrq: begin
          deadline = cycle + longint'(data);
          while (!irq && cycle < deadline) @(posedge clk);
          result = 32'(irq);
        end
        HeaderWait: wait_cycles(data);
        HeaderSensorStart: header_sensor_start = 1'b1;
        HeaderDone: ;
        default: tb_check(1'b0, $sformatf("header_job: request %0d", request));
      endcase
    end while (request != HeaderDone);

    header_bursts_on = 1'b0;
    tb_header_end();
    void'(tb_missing(job.job_id, 1));
    check_samples(job, job.stripes);
  endtask
