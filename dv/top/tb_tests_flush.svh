  import "DPI-C" function int tb_flush_plan(
    input int seed,
    input int bands,
    input int stripes,
    input int cube_cap,
    input int budget
  );
  import "DPI-C" function void tb_flush_cut(
    input int index,
    output int stripe,
    output int cube,
    output int payload,
    output int flush_start,
    output int stream
  );
  import "DPI-C" function void tb_flush_confirm(input int job_id);
  import "DPI-C" function void tb_flush_decode(
    input int unsigned packet_address,
    input int index
  );

  // the cap is one share per cube, because at two shares the final pass of every cube falls
  // below the threshold, so no flush byte is ever sent
  task automatic test_flush_cut();
    job_t job;
    int cuts;
    int stripe;
    int cube;
    int payload;
    int flush_start;
    int stream;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 1, JobFixedRate, 13);
    job.cap = 4;
    cuts = 0;
    for (int budget = 16 * 1024; budget <= 16 * 4096 && cuts == 0; budget += 16) begin
      cuts = tb_flush_plan(job.seed, job.bands, job.stripes, job.cap, budget);
      job.budget = budget;
    end
    tb_check(cuts > 0, "flush_cut: no budget up to 4096 bytes per band cuts a cube inside its flush");
    if (cuts == 0) return;
    tb_flush_confirm(job.job_id);
    for (int i = 0; i < cuts; i++) begin
      tb_flush_cut(i, stripe, cube, payload, flush_start, stream);
      $display("flush_cut: budget %0d, stripe %0d cube %0d cut at %0d, flush bytes %0d to %0d",
               job.budget, stripe, cube, payload, flush_start, stream - 1);
    end

    consumer_on = 1'b1;
    run_job(job, 1000);
    for (int i = 0; i < cuts; i++) begin
      tb_flush_cut(i, stripe, cube, payload, flush_start, stream);
      tb_flush_decode(DringBase + tb_packet_offset(job.job_id, stripe, cube), i);
    end
    expect_reg(RegStatPackets, '1, job.packets, "STAT_PACKETS");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
  endtask
