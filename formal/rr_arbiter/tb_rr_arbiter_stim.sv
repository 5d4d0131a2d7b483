module tb_rr_arbiter_stim #(
    parameter int unsigned Count = 4,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 20000,
    localparam int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  logic [Count-1:0] request;
  logic enable;
  logic [Count-1:0] grant;
  logic [IndexWidth-1:0] grant_index;
  logic checked;

  lmj_rr_arbiter_formal #(
      .Count(Count)
  ) u_formal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request),
      .enable_i     (enable),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .checked_o    (checked)
  );

  tb_random::generator random = new(Seed);
  int unsigned grants = 0;
  int unsigned contended = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (checked) grants <= grants + 1;
      if (checked && (request == '1)) contended <= contended + 1;
    end
  end

  // requests mostly stay up until granted, as a client's valid does
  initial begin
    int unsigned request_percent;
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    request = '0;
    enable = 1'b0;
    request_percent = 50;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 500 == 0) request_percent = 10 + random.below(91);
      @(negedge clk_i);
      for (int unsigned requester = 0; requester < Count; requester++) begin
        if (request[requester] && !grant[requester]) begin
          request[requester] = !random.chance(5);
        end else begin
          request[requester] = random.chance(request_percent);
        end
      end
      enable = random.chance(80);
    end

    passed_o = grants;
    if (grants < Cycles / 10) begin
      $display("arbiter %0d: only %0d grants", Count, grants);
      failed_o++;
    end
    if (contended == 0) begin
      $display("arbiter %0d: never granted with every request up", Count);
      failed_o++;
    end
    done_o = 1'b1;
  end

endmodule
