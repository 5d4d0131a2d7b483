  // two 9/7 stripes, fixed rate or fixed quality with the quality plane in the middle
  task automatic test_main_97(input int bands, input int mode);
    job_t job;
    int top_planes;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, bands, 2, mode, 97);
    job.filter = 1;
    if (mode == JobFixedQuality) begin
      prepare(job);
      top_planes = tb_job_top_plane(job.job_id);
      tb_check(top_planes > 1, $sformatf("top plane count %0d", top_planes));
      job.quality = top_planes / 2;
      $display("quality plane %0d, top plane count %0d", job.quality, top_planes);
    end
    check_budget_fill = mode == JobFixedRate;
    consumer_on = 1'b1;
    run_job(job, (bands > 16) == (mode == JobFixedRate) ? 295 : 1000);
    tb_decode_report(job.slot);
    expect_reg(RegStatPackets, '1, job.packets, "STAT_PACKETS");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
    expect_reg(RegStatFilled, '1, 0, "STAT_FILLED");
    expect_reg(RegStatBusErrors, '1, 0, "STAT_BUS_ERRORS");
  endtask

  // START is retried every 100 clocks from the previous job's last beat and must be accepted
  // while a descriptor of the earlier jobs is still to be written
  task automatic start_after(input job_t job, input job_t previous, input int unsigned owed);
    bit accepted;
    int unsigned tries;
    longint unsigned last_beat;
    int unsigned written;
    last_beat = u_sensor.last_beat_cycle;
    accepted = 1'b0;
    tries = 0;
    while (!accepted && tries < 20000) begin
      start(accepted);
      tries++;
      if (!accepted) wait_cycles(100);
    end
    written = descriptor_writes;
    tb_check(accepted, $sformatf("START of job %0d never accepted", job.job_id));
    $display("job %0d: START %0d clocks after job %0d's last beat, %0d tries, %0d of %0d written",
             job.job_id, cycle - last_beat, previous.job_id, tries, written, owed);
    tb_check(written < owed, $sformatf(
             "job %0d: START accepted only after every descriptor of the earlier jobs was written",
             job.job_id));
    if (tries > 1) begin
      expect_reg(RegErrorLog, 32'hFF, ReasonRefused, "reason of the refused STARTs");
      reg_write(RegIrqStatus, 32'h1 << IrqRefused);
    end
  endtask

  // 9/7 then 5/3 then 9/7, each with another band count, at the flight rate
  task automatic test_filter_switch();
    job_t jobs[3];
    int unsigned packets_before;
    program_rings(32'h0100_0000, 1024);
    jobs[0] = make_job(0, PatternScene, 16, 2, JobFixedRate, 111);
    jobs[0].filter = 1;
    jobs[1] = make_job(1, PatternScene, 32, 1, JobFixedQuality, 112);
    jobs[2] = make_job(2, PatternScene, 16, 1, JobFixedRate, 113);
    jobs[2].filter = 1;
    foreach (jobs[index]) prepare(jobs[index]);
    tb_check(descriptor_writes == 0, "descriptor writes before the first job");
    consumer_on = 1'b1;
    u_sensor.rate_permille = 295;

    packets_before = 0;
    foreach (jobs[index]) begin
      program_job(jobs[index]);
      if (index == 0) start_when_accepted(jobs[index], 100000);
      else start_after(jobs[index], jobs[index-1], packets_before);
      u_sensor.send_lines(jobs[index].slot, 0, jobs[index].stripes * StripeLines,
                          jobs[index].bands);
      packets_before += jobs[index].packets;
    end

    packets_before = 0;
    foreach (jobs[index]) begin
      finish_job(jobs[index], packets_before, index == 2);
      tb_decode_report(jobs[index].slot);
      packets_before += jobs[index].packets;
    end
    expect_reg(RegStatPackets, '1, packets_before, "STAT_PACKETS");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
    expect_reg(RegStatBusErrors, '1, 0, "STAT_BUS_ERRORS");
  endtask
