  // region-of-interest priority

  import "DPI-C" function void tb_weights_clear();
  import "DPI-C" function void tb_weights_set(
    input int segment,
    input int unsigned value
  );
  import "DPI-C" function int unsigned tb_weights_word(input int segment);
  import "DPI-C" function int unsigned tb_weight_cap(
    input int job_id,
    input int w
  );
  import "DPI-C" function int tb_cube_payload(
    input int job_id,
    input int stripe,
    input int cube
  );
  import "DPI-C" function real tb_cube_psnr(
    input int job_id,
    input int stripe,
    input int cube
  );
  import "DPI-C" function int tb_clamped_segments(
    input int job_id,
    input int stripe
  );

  // tables of the rate runs
  localparam int PriorityNone = 0;
  localparam int PriorityMixed = 1;
  localparam int PriorityTop = 2;

  localparam int unsigned PacketOverhead = 48;
  localparam int unsigned HullRecordBytes = 1024;
  localparam int unsigned SingleCube = 10;

  // CUBE_PRIORITY_0 to CUBE_PRIORITY_15, segment k in element k
  typedef logic [PriorityRegs-1:0][31:0] priority_table_t;

  typedef struct {
    int job;
    int stripe;
    int cube;
    int top;
    int passes;
    int weight;
    int unsigned payload;
    int unsigned stream;
    logic [7:0] flags;
  } roi_header_t;

  priority_table_t rate_priorities = '0;

  function automatic int priority_of(input priority_table_t priorities, input int cube);
    return int'(priorities[cube/16][2*(cube%16)+:2]);
  endfunction

  // each segment holds every priority four times, so that S is 3.75 N for any band count
  function automatic priority_table_t mixed_priorities(input int offset);
    priority_table_t priorities;
    for (int segment = 0; segment < PriorityRegs; segment++) begin
      for (int column = 0; column < 16; column++) begin
        priorities[segment][2*column+:2] = 2'((column + column / 4 + segment + offset) % 4);
      end
    end
    return priorities;
  endfunction

  function automatic priority_table_t single_priority(input int cube, input int w);
    priority_table_t priorities;
    priorities = '0;
    priorities[cube/16][2*(cube%16)+:2] = 2'(w);
    return priorities;
  endfunction

  function automatic int unsigned padded(input int unsigned bytes);
    return (bytes + 15) & ~32'd15;
  endfunction

  // cap_w in quarter shares over the job's B cubes
  function automatic int unsigned weighted_cap(input job_t job, input priority_table_t priorities,
                                               input int w);
    longint unsigned sum;
    sum = 0;
    for (int cube = 0; cube < job.bands; cube++) sum += 64'd1 << priority_of(priorities, cube);
    return int'((longint'(job.cap) * (64'd1 << w) * longint'(job.bands)) / sum);
  endfunction

  function automatic int unsigned cap_bytes(input job_t job, input int unsigned quarters);
    int unsigned share;
    int unsigned limit;
    share = (int'(job.budget) / job.bands) & ~32'd15;
    limit = share < PacketOverhead ? 0 : share - PacketOverhead;
    return int'((longint'(quarters) * limit) / 4);
  endfunction

  // the model's table for the next prepared job
  task automatic load_priorities(input priority_table_t priorities);
    int differing;
    tb_weights_clear();
    for (int segment = 0; segment < PriorityRegs; segment++) begin
      tb_weights_set(segment, priorities[segment]);
    end
    differing = 0;
    for (int segment = 0; segment < PriorityRegs; segment++) begin
      if (tb_weights_word(segment) != priorities[segment]) differing++;
    end
    tb_check(differing == 0, $sformatf(
             "model: %0d priority words differ from those given", differing));
  endtask

  task automatic prepare_priorities(ref job_t job, input priority_table_t priorities);
    load_priorities(priorities);
    prepare(job);
  endtask

  // every register written and read back, for the next START
  task automatic program_priorities(input priority_table_t priorities);
    for (int segment = 0; segment < PriorityRegs; segment++) begin
      reg_write(RegCubePriority + 12'(4 * segment), priorities[segment]);
    end
    for (int segment = 0; segment < PriorityRegs; segment++) begin
      expect_reg(RegCubePriority + 12'(4 * segment), '1, priorities[segment], $sformatf(
                 "CUBE_PRIORITY_%0d", segment));
    end
  endtask

  // the quality plane at half the job's top plane count, then the job prepared again with it
  task automatic prepare_middle_quality(ref job_t job, input priority_table_t priorities);
    int top_planes;
    prepare_priorities(job, priorities);
    top_planes = tb_job_top_plane(job.job_id);
    tb_check(top_planes > 1, $sformatf("job %0d: top plane count %0d", job.job_id, top_planes));
    job.quality = top_planes / 2;
    $display("job %0d: quality plane %0d, top plane count %0d", job.job_id, job.quality,
             top_planes);
    prepare_priorities(job, priorities);
  endtask

  // the model's caps against the rule
  task automatic check_weighted_caps(input job_t job, input priority_table_t priorities);
    int unsigned caps[4];
    for (int w = 0; w < 4; w++) begin
      caps[w] = weighted_cap(job, priorities, w);
      tb_check(tb_weight_cap(job.job_id, w) == caps[w], $sformatf(
               "job %0d: model cap of priority %0d is %0d quarter shares, expected %0d",
               job.job_id,
               w,
               tb_weight_cap(job.job_id, w),
               caps[w]
               ));
    end
    $display("job %0d: caps %0d %0d %0d %0d quarter shares, %0d %0d %0d %0d bytes", job.job_id,
             caps[0], caps[1], caps[2], caps[3], cap_bytes(job, caps[0]), cap_bytes(job, caps[1]),
             cap_bytes(job, caps[2]), cap_bytes(job, caps[3]));
  endtask

  // header of the engine's packet behind a descriptor, from the rings
  function automatic roi_header_t read_priority_header(input int unsigned index);
    roi_header_t header;
    int unsigned address;
    int unsigned first_byte;
    logic [31:0] word;
    address = DescBase + 16 * (index & (desc_count - 1));
    first_byte = tb_mem_word(MemMass, address);
    word = tb_mem_word(MemMass, address + 8);
    header.job = int'(word[7:0]);
    header.stripe = int'(word[23:8]);
    header.cube = int'(word[31:24]);
    word = tb_mem_word(MemMass, ring_address(first_byte + 12));
    header.top = int'(word[15:8]);
    header.passes = int'(word[23:16]);
    header.weight = int'(word[31:24]);
    header.payload = tb_mem_word(MemMass, ring_address(first_byte + 20));
    header.stream = tb_mem_word(MemMass, ring_address(first_byte + 24));
    header.flags = 8'(tb_mem_word(MemMass, ring_address(first_byte + 28)));
    return header;
  endfunction

  // The engine's published packets of a job against the priority rules, apart from the model:
  // byte 15 in every mode, the stop plane in fixed quality, the weighted cap and the stripe's
  // outcome in fixed rate. None of these jobs may overflow its slot.
  task automatic check_priority_headers(input job_t job, input priority_table_t priorities);
    logic [31:0] produced;
    bit unwrapped;
    int found;
    int wrong_priority;
    int wrong_stop;
    int wrong_length;
    int overflowed;
    int unsigned caps[4];
    int counts[4];
    longint unsigned payloads[4];
    longint unsigned held[int];
    longint unsigned used[int];
    int cubes[int];
    int cut[int];
    int over_flags[int];

    check_rings_unwrapped($sformatf("job %0d headers", job.job_id), produced, unwrapped);
    if (!unwrapped) return;
    for (int w = 0; w < 4; w++) begin
      caps[w] = cap_bytes(job, weighted_cap(job, priorities, w));
      counts[w] = 0;
      payloads[w] = 0;
    end
    found = 0;
    wrong_priority = 0;
    wrong_stop = 0;
    wrong_length = 0;
    overflowed = 0;

    for (int unsigned index = 0; index < produced; index++) begin
      roi_header_t header;
      int w;
      bit stop_ok;
      bit length_ok;
      header = read_priority_header(index);
      if (header.job != (job.job_id & 'hFF)) continue;
      found++;
      w = priority_of(priorities, header.cube);
      counts[w]++;
      payloads[w] += 64'(header.payload);
      if (header.weight != w) begin
        if (wrong_priority == 0) begin
          $display("job %0d stripe %0d cube %0d: header byte 15 is %02x, priority %0d",
                   header.job, header.stripe, header.cube, header.weight, w);
        end
        wrong_priority++;
      end

      case (job.mode)
        JobFixedRate: begin
          // coding stops at the first pass end at or above the cap, so a stream short of its
          // last pass has reached the cap, and a cap of 0 leaves the first pass alone. A slot
          // overflow ends it earlier and is counted on its own.
          stop_ok = header.passes == 2 * header.top || header.stream >= caps[w];
          if (caps[w] == 0 && header.top > 0) stop_ok = header.passes == 1;
          if (header.flags[3]) stop_ok = 1'b1;
          length_ok = header.payload <= header.stream;
        end
        JobFixedQuality: begin
          int stop;
          stop = job.quality > w ? job.quality - w : 0;
          stop_ok = header.passes == (header.top > stop ? 2 * (header.top - stop) : 0);
          length_ok = header.payload == header.stream;
        end
        default: begin
          stop_ok = header.passes == 2 * header.top;
          length_ok = header.payload == header.stream;
        end
      endcase
      if (!stop_ok) begin
        if (wrong_stop == 0) begin
          $display(
              "job %0d stripe %0d cube %0d, priority %0d: %0d passes of top plane count %0d, stream %0d bytes, cap %0d bytes",
              header.job, header.stripe, header.cube, w, header.passes, header.top, header.stream,
              caps[w]);
        end
        wrong_stop++;
      end
      if (!length_ok) wrong_length++;
      if (header.flags[3]) begin
        $display("job %0d stripe %0d cube %0d, priority %0d: slot overflow, stream %0d bytes, %0d passes of top plane count %0d",
                 header.job, header.stripe, header.cube, w, header.stream, header.passes,
                 header.top);
        overflowed++;
      end

      if (!cubes.exists(header.stripe)) begin
        cubes[header.stripe] = 0;
        cut[header.stripe] = 0;
        over_flags[header.stripe] = 0;
        held[header.stripe] = 0;
        used[header.stripe] = 0;
      end
      cubes[header.stripe]++;
      held[header.stripe] += 64'(PacketOverhead + padded(header.stream));
      used[header.stripe] += 64'(PacketOverhead + padded(header.payload));
      if (header.payload != header.stream) cut[header.stripe]++;
      if (header.flags[4]) over_flags[header.stripe]++;
    end

    $display("job %0d: %0d packets, priority 0 to 3 in %0d %0d %0d %0d cubes", job.job_id, found,
             counts[0], counts[1], counts[2], counts[3]);
    for (int w = 0; w < 4; w++) begin
      if (counts[w] != 0) begin
        $display("job %0d: priority %0d, mean payload %0d bytes", job.job_id, w,
                 payloads[w] / longint'(counts[w]));
      end
    end
    tb_check(found == job.packets, $sformatf(
             "job %0d: %0d packets in the rings, expected %0d", job.job_id, found, job.packets));
    tb_check(wrong_priority == 0, $sformatf(
             "job %0d: %0d packets without their cube's priority in header byte 15",
             job.job_id,
             wrong_priority
             ));
    tb_check(wrong_stop == 0, $sformatf(
             "job %0d: %0d packets whose coding did not stop where the priority puts it",
             job.job_id,
             wrong_stop
             ));
    tb_check(wrong_length == 0, $sformatf(
             "job %0d: %0d packets with a payload that breaks the mode's length rule",
             job.job_id,
             wrong_length
             ));
    tb_check(overflowed == 0, $sformatf(
             "job %0d: %0d packets with header bit 3 (slot overflow)", job.job_id, overflowed));

    // the outcome of each stripe
    foreach (cubes[stripe]) begin
      longint unsigned overhead;
      overhead = longint'(PacketOverhead) * job.bands;
      tb_check(cubes[stripe] == job.bands, $sformatf(
               "job %0d stripe %0d: %0d packets, expected %0d",
               job.job_id,
               stripe,
               cubes[stripe],
               job.bands
               ));
      if (job.mode != JobFixedRate) begin
        tb_check(over_flags[stripe] == 0, $sformatf(
                 "job %0d stripe %0d: %0d packets with header bit 4 outside fixed rate",
                 job.job_id,
                 stripe,
                 over_flags[stripe]
                 ));
      end else if (overhead > longint'(job.budget)) begin
        tb_check(over_flags[stripe] == job.bands && used[stripe] == overhead, $sformatf(
                 "job %0d stripe %0d over budget: %0d packets with header bit 4, %0d bytes",
                 job.job_id,
                 stripe,
                 over_flags[stripe],
                 used[stripe]
                 ));
      end else if (held[stripe] > longint'(job.budget)) begin
        tb_check(over_flags[stripe] == 0 && used[stripe] <= longint'(job.budget) &&
                     used[stripe] + 15 >= longint'(job.budget), $sformatf(
                 "job %0d stripe %0d: %0d of %0d bytes with %0d held, %0d packets with header bit 4",
                 job.job_id,
                 stripe,
                 used[stripe],
                 job.budget,
                 held[stripe],
                 over_flags[stripe]
                 ));
      end else begin
        tb_check(over_flags[stripe] == 0 && cut[stripe] == 0, $sformatf(
                 "job %0d stripe %0d: cubes hold %0d of %0d bytes, yet %0d packets cut and %0d with header bit 4",
                 job.job_id,
                 stripe,
                 held[stripe],
                 job.budget,
                 cut[stripe],
                 over_flags[stripe]
                 ));
      end
      if (job.mode == JobFixedRate) begin
        $display("job %0d stripe %0d: %0d bytes written, %0d held, budget %0d", job.job_id,
                 stripe, used[stripe], held[stripe], job.budget);
      end
    end
  endtask

  // Prepared jobs with their tables, at one sample per clock, each started as soon as START is
  // accepted. The registers of the next job are written while the one before is in flight,
  // right after its START when early is set and after its last beat otherwise.
  task automatic run_priority_jobs(input job_t jobs[$], input priority_table_t tables[$],
                                   input bit early);
    int unsigned packets_before;
    int unsigned packets;
    bit idle;
    logic [31:0] data;
    packets_before = consumed;
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;

    program_job(jobs[0]);
    program_priorities(tables[0]);
    start_when_accepted(jobs[0], 400000);
    foreach (jobs[index]) begin
      bit later;
      later = index + 1 < jobs.size();
      if (later && early) begin
        program_job(jobs[index+1]);
        program_priorities(tables[index+1]);
      end
      u_sensor.send_lines(jobs[index].slot, 0, jobs[index].stripes * StripeLines,
                          jobs[index].bands);
      if (later && !early) begin
        program_job(jobs[index+1]);
        program_priorities(tables[index+1]);
      end
      if (later) start_when_accepted(jobs[index+1], 400000);
    end

    packets = packets_before;
    foreach (jobs[index]) begin
      finish_job(jobs[index], packets, 1'b0);
      packets += jobs[index].packets;
    end
    wait_idle(job_timeout(jobs[jobs.size()-1]), idle);
    tb_check(idle, $sformatf("engine not idle after %0d jobs", jobs.size()));
    reg_read(RegStatus, data);
    tb_check(!data[StatusError], $sformatf("STATUS %08x with the job error bit", data));
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone] && data[IrqDescriptor] && !data[IrqJobError] && !data[IrqDropped] &&
                 !data[IrqEcc], $sformatf("IRQ_STATUS %08x after %0d jobs", data, jobs.size()));
    tb_check(irq == |(data & 32'h3F), $sformatf("irq_o %0b with IRQ_STATUS %08x", irq, data));
    reg_write(RegIrqStatus, data);
    expect_reg(RegDringWr, '1, tb_ring_written(), "DRING_WR");
    expect_reg(RegStatPackets, '1, packets, "STAT_PACKETS");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
    expect_reg(RegStatOverlong, '1, 0, "STAT_OVERLONG");

    foreach (jobs[index]) begin
      check_priority_headers(jobs[index], tables[index]);
      if (jobs[index].mode == JobFixedRate) check_weighted_caps(jobs[index], tables[index]);
      if (jobs[index].mode != JobLossless) tb_decode_report(jobs[index].slot);
    end
  endtask

  // every mode and both filters with mixed tables, one 16-band stripe each
  task automatic test_roi_mixed();
    job_t jobs[$];
    priority_table_t tables[$];
    program_rings(32'h0100_0000, 1024);
    jobs.push_back(make_job(0, PatternScene, 16, 1, JobLossless, 201));
    jobs.push_back(make_job(1, PatternScene, 16, 1, JobFixedRate, 202));
    jobs.push_back(make_job(2, PatternScene, 16, 1, JobFixedRate, 203));
    jobs.push_back(make_job(3, PatternScene, 16, 1, JobFixedQuality, 204));
    jobs.push_back(make_job(4, PatternScene, 16, 1, JobFixedQuality, 205));
    jobs[2].filter = 1;
    jobs[4].filter = 1;
    foreach (jobs[index]) tables.push_back(mixed_priorities(index));
    foreach (jobs[index]) begin
      job_t job;
      job = jobs[index];
      if (job.mode == JobFixedQuality) prepare_middle_quality(job, tables[index]);
      else prepare_priorities(job, tables[index]);
      jobs[index] = job;
    end
    run_priority_jobs(jobs, tables, 1'b0);
  endtask

  // every cube at priority 3, 32 bands. With one priority throughout, cap_w is the cube cap
  // and every bin moves up by 48, so unless a segment is clamped each payload must be that of the
  // same scene without priorities, which the model codes alone for the comparison.
  task automatic test_roi_all_top();
    job_t job;
    job_t plain;
    priority_table_t tables[$];
    int clamped;
    int differing;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 32, 1, JobFixedRate, 221);
    plain = make_job(1, PatternScene, 32, 1, JobFixedRate, 222);
    plain.seed = job.seed;
    tables.push_back('1);
    prepare_priorities(plain, '0);
    prepare_priorities(job, tables[0]);
    tb_check(tb_weight_cap(job.job_id, 3) == job.cap, $sformatf(
             "model cap %0d quarter shares with every cube at priority 3, expected the cube cap %0d",
             tb_weight_cap(job.job_id, 3),
             job.cap
             ));
    run_priority_jobs('{job}, tables, 1'b0);

    clamped = tb_clamped_segments(job.job_id, 0);
    $display("job %0d: %0d segments at the clamp", job.job_id, clamped);
    if (clamped != 0) return;
    differing = 0;
    for (int cube = 0; cube < job.bands; cube++) begin
      if (tb_cube_payload(job.job_id, 0, cube) != tb_cube_payload(plain.job_id, 0, cube)) begin
        if (differing == 0) begin
          $display("cube %0d: payload %0d at priority 3, %0d without priorities", cube,
                   tb_cube_payload(job.job_id, 0, cube), tb_cube_payload(plain.job_id, 0, cube));
        end
        differing++;
      end
    end
    tb_check(differing == 0, $sformatf(
             "%0d payloads at priority 3 throughout differ from those without priorities",
             differing));
  endtask

  // One priority-3 cube among priority-0 cubes, and the same scene without priorities first.
  // The cube must get a longer payload and decode to a higher PSNR.
  task automatic test_roi_single();
    job_t plain;
    job_t job;
    priority_table_t plain_tables[$];
    priority_table_t tables[$];
    int payloads[2];
    real psnr[2];
    program_rings(32'h0100_0000, 1024);
    plain = make_job(0, PatternScene, 16, 1, JobFixedRate, 211);
    job = make_job(1, PatternScene, 16, 1, JobFixedRate, 212);
    job.seed = plain.seed;
    plain_tables.push_back('0);
    tables.push_back(single_priority(SingleCube, 3));

    prepare_priorities(plain, plain_tables[0]);
    run_priority_jobs('{plain}, plain_tables, 1'b0);
    prepare_priorities(job, tables[0]);
    run_priority_jobs('{job}, tables, 1'b0);

    payloads[0] = tb_cube_payload(plain.job_id, 0, SingleCube);
    payloads[1] = tb_cube_payload(job.job_id, 0, SingleCube);
    psnr[0] = tb_cube_psnr(plain.job_id, 0, SingleCube);
    psnr[1] = tb_cube_psnr(job.job_id, 0, SingleCube);
    $display("cube %0d: payload %0d bytes and PSNR %.2f dB without priority, %0d bytes and %.2f dB at priority 3",
             SingleCube, payloads[0], psnr[0], payloads[1], psnr[1]);
    tb_check(payloads[0] >= 0 && payloads[1] > payloads[0], $sformatf(
             "cube %0d: payload %0d bytes at priority 3, %0d without",
             SingleCube,
             payloads[1],
             payloads[0]
             ));
    tb_check(psnr[1] > psnr[0], $sformatf(
             "cube %0d: PSNR %.2f dB at priority 3, %.2f dB without", SingleCube, psnr[1], psnr[0]));
  endtask

  // Two 9/7 stripes with priority-3 cubes between priority-0 ones. The 9/7 gain gives the
  // steepest segments, and the test fails unless the model clamps at least one of them.
  task automatic test_roi_clamp();
    job_t job;
    priority_table_t alternate;
    priority_table_t tables[$];
    int clamped;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 2, JobFixedRate, 231);
    job.filter = 1;
    alternate = '0;
    for (int cube = 0; cube < 256; cube += 2) alternate[cube/16][2*(cube%16)+:2] = 2'd3;
    tables.push_back(alternate);
    prepare_priorities(job, tables[0]);
    clamped = 0;
    for (int stripe = 0; stripe < job.stripes; stripe++) begin
      int segments;
      segments = tb_clamped_segments(job.job_id, stripe);
      $display("job %0d stripe %0d: %0d segments at the clamp", job.job_id, stripe, segments);
      clamped += segments;
    end
    tb_check(clamped > 0, $sformatf(
             "job %0d: no hull segment reaches bin 767, so the clamp is not exercised", job.job_id
             ));
    run_priority_jobs('{job}, tables, 1'b0);
  endtask

  // fixed quality at plane 0 with mixed tables, one 16-band stripe with each filter
  task automatic test_roi_quality_zero();
    job_t jobs[$];
    priority_table_t tables[$];
    program_rings(32'h0100_0000, 1024);
    jobs.push_back(make_job(0, PatternScene, 16, 1, JobFixedQuality, 241));
    jobs.push_back(make_job(1, PatternScene, 16, 1, JobFixedQuality, 242));
    jobs[1].filter = 1;
    tables.push_back(mixed_priorities(0));
    tables.push_back(mixed_priorities(2));
    foreach (jobs[index]) begin
      job_t job;
      job = jobs[index];
      job.quality = 0;
      prepare_priorities(job, tables[index]);
      jobs[index] = job;
    end
    run_priority_jobs(jobs, tables, 1'b0);
  endtask

  // Three jobs with their own tables, an all-zero one among them. Each job's registers are
  // rewritten right after the START of the job before, while that job has not sent a line.
  task automatic test_roi_back_to_back();
    job_t jobs[$];
    priority_table_t tables[$];
    program_rings(32'h0100_0000, 1024);
    jobs.push_back(make_job(0, PatternScene, 32, 1, JobFixedRate, 251));
    jobs.push_back(make_job(1, PatternScene, 16, 1, JobFixedQuality, 252));
    jobs.push_back(make_job(2, PatternScene, 16, 1, JobFixedRate, 253));
    jobs[2].filter = 1;
    tables.push_back(mixed_priorities(1));
    tables.push_back('1);
    tables.push_back('0);
    foreach (jobs[index]) begin
      job_t job;
      job = jobs[index];
      if (job.mode == JobFixedQuality) prepare_middle_quality(job, tables[index]);
      else prepare_priorities(job, tables[index]);
      jobs[index] = job;
    end
    run_priority_jobs(jobs, tables, 1'b1);
  endtask

  // Budgets of 47, 48 and 56 bytes per cube and 64 bytes per cube plus 8 in all, with mixed
  // tables. The first is over budget, and the next two give a limit of 0, so every cap is 0.
  task automatic test_roi_budget_edges();
    job_t jobs[$];
    priority_table_t tables[$];
    int unsigned per_cube[4];
    program_rings(32'h0100_0000, 1024);
    per_cube = '{47, 48, 56, 64};
    foreach (per_cube[index]) begin
      job_t job;
      job = make_job(index, PatternScene, 16, 1, JobFixedRate, 191 + index);
      job.budget = job.bands * per_cube[index] + (index == 3 ? 8 : 0);
      tables.push_back(mixed_priorities(index));
      prepare_priorities(job, tables[index]);
      $display("job %0d: budget %0d bytes", job.job_id, job.budget);
      jobs.push_back(job);
    end
    run_priority_jobs(jobs, tables, 1'b0);
  endtask

  // Slots of 24 KB, with room for twice the largest weighted cap and less than eight times the
  // unweighted cap. A priority-3 cube that passes the unweighted cap must still end inside its
  // slot.
  task automatic test_roi_small_slot();
    job_t job;
    priority_table_t tables[$];
    int unsigned room;
    int unsigned largest;
    int unsigned unweighted;
    int unsigned beyond;
    logic [31:0] produced;
    bit unwrapped;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 32, 1, JobFixedRate, 181);
    // A cube codes on to the first pass end at or above its cap, so its stream passes the cap
    // by up to one pass. The room is sized at twice the largest cap for that, and stays below
    // the eight times the unweighted cap that a cap scaled by 2^w alone would need.
    job.slot_bytes = 24576;
    job.cap = 10;
    tables.push_back(mixed_priorities(0));
    room = job.slot_bytes - HullRecordBytes;
    largest = cap_bytes(job, weighted_cap(job, tables[0], 3));
    unweighted = cap_bytes(job, job.cap);
    $display("stream room %0d bytes, largest weighted cap %0d bytes, unweighted cap %0d bytes",
             room, largest, unweighted);
    tb_check(2 * largest <= room && room < 8 * unweighted, $sformatf(
             "room %0d bytes not between twice the largest cap %0d and 8 times the unweighted cap %0d",
             room,
             largest,
             unweighted
             ));
    prepare_priorities(job, tables[0]);
    tb_check(tb_job_count(job.job_id, CountOverlong) == 0, "model: packets with slot overflow");
    run_priority_jobs('{job}, tables, 1'b0);

    // priority-3 cubes coded past the unweighted cap
    check_rings_unwrapped("small slot", produced, unwrapped);
    beyond = 0;
    for (int unsigned index = 0; unwrapped && index < produced; index++) begin
      roi_header_t header;
      header = read_priority_header(index);
      if (header.job == (job.job_id & 'hFF) && header.weight == 3 && header.stream > unweighted) beyond++;
    end
    $display("%0d priority-3 cubes coded past the unweighted cap", beyond);
    tb_check(beyond > 0, "no priority-3 cube coded past the unweighted cap, so the slot is not tested");
  endtask

  // table of a rate run, given to the model and written for the next START
  task automatic load_rate_priorities(input int kind);
    rate_priorities = kind == PriorityTop ? '1 : mixed_priorities(0);
    load_priorities(rate_priorities);
    program_priorities(rate_priorities);
    $display("rate run with %s", kind == PriorityTop ? "every cube at priority 3" : "a mixed table");
  endtask

  function automatic priority_table_t rate_table();
    return rate_priorities;
  endfunction

  task automatic test_roi(input string name);
    case (name)
      "roi_mixed": test_roi_mixed();
      "roi_all_top": test_roi_all_top();
      "roi_single": test_roi_single();
      "roi_clamp": test_roi_clamp();
      "roi_quality_zero": test_roi_quality_zero();
      "roi_back_to_back": test_roi_back_to_back();
      "roi_budget_edges": test_roi_budget_edges();
      default: test_roi_small_slot();
    endcase
  endtask
