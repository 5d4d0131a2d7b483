module lmj_cube_loader_unpack
  import lmj_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          abort_i,
    input  logic                          job_valid_i,
    output logic                          job_ready_o,
    input  cube_job_t                     job_i,
    input  logic      [Cfg.num_lanes-1:0] lane_ready_i,
    output logic                          room_o,
    input  logic                          beat_request_i,
    input  logic                          beat_valid_i,
    input  logic      [ AxiDataWidth-1:0] beat_i,
    input  logic                          beat_error_i,
    input  logic                          beat_uncorrectable_i,
    output logic                          fill_valid_o,
    output fill_req_t                     fill_o,
    output logic      [    LaneWidth-1:0] lane_o,
    output logic                          done_valid_o,
    input  logic                          done_ready_i,
    output cube_job_t                     done_job_o,
    output logic                          done_error_o,
    output logic                          idle_o
);

  localparam int unsigned RowPairBits = 32 * StoreWidth;
  localparam int unsigned AccBits = RowPairBits + 2 * AxiDataWidth;
  localparam int unsigned AccCountWidth = $clog2(AccBits + 1);
  localparam int unsigned LastSubband = Subbands - 1;
  localparam int unsigned CubeBeats = CubeBytes / AxiStrbWidth;
  localparam int unsigned BeatCountWidth = $clog2(CubeBeats + 1);

  typedef enum logic [1:0] {
    StateIdle,
    StateActive,
    StateFinish
  } state_e;

  state_e state_q;
  cube_job_t job_q;
  logic error_q;

  // bit accumulator
  logic [AccBits-1:0] acc_q;
  logic [AccCountWidth-1:0] acc_count_q;
  logic [BeatCountWidth-1:0] beats_asked_q;
  logic [AccCountWidth-1:0] row_need;
  logic extract;
  logic [AccCountWidth-1:0] count_after;

  // row pair position of the next extraction
  logic [SubbandWidth-1:0] next_subband_q;
  logic [2:0] next_band_q;
  logic [2:0] next_pair_q;
  logic rows_done_q;
  logic [1:0] next_level;
  logic [2:0] band_last;
  logic [2:0] pair_last;

  // row pair being written as leaf words
  logic row_valid_q;
  logic [RowPairBits-1:0] row_q;
  logic [SubbandWidth-1:0] row_subband_q;
  logic [2:0] row_band_q;
  logic [2:0] row_pair_q;
  logic [2:0] leaf_q;
  logic [2:0] leaf_last;
  logic [1:0] row_level;
  logic row_finish;
  logic last_row_q;
  logic [4:0] row_width;
  logic [LeafWordWidth-1:0] leaf_word;
  logic [LeafAddrWidth-1:0] leaf_addr;

  function automatic logic [1:0] level_of(input logic [SubbandWidth-1:0] subband);
    return (subband < 5'd8) ? 2'd3 : (subband < 5'd15) ? 2'd2 : 2'd1;
  endfunction

  // extents of the subband, minus one
  function automatic logic [2:0] extent_last(input logic [1:0] level);
    return (level == 2'd3) ? 3'd1 : (level == 2'd2) ? 3'd3 : 3'd7;
  endfunction

  assign next_level = level_of(next_subband_q);
  assign band_last = extent_last(next_level);
  assign pair_last = extent_last(next_level);
  assign row_level = level_of(row_subband_q);
  assign leaf_last = extent_last(row_level);
  assign row_width = (row_level == 2'd3) ? 5'd4 : (row_level == 2'd2) ? 5'd8 : 5'd16;
  assign row_need = (next_level == 2'd3) ? AccCountWidth'(8 * StoreWidth)
                  : (next_level == 2'd2) ? AccCountWidth'(16 * StoreWidth)
                  : AccCountWidth'(32 * StoreWidth);

  assign row_finish = row_valid_q && (leaf_q == leaf_last);
  assign extract = (state_q == StateActive) && !rows_done_q && (!row_valid_q || row_finish)
                && (acc_count_q >= row_need);
  assign count_after = extract ? acc_count_q - row_need : acc_count_q;

  // a read is asked for only while the beat in flight and the new one both fit
  assign room_o = (state_q == StateActive) && (beats_asked_q != BeatCountWidth'(CubeBeats))
               && (32'(acc_count_q) + 32'(beat_valid_i) * AxiDataWidth + AxiDataWidth <= AccBits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_count_q   <= '0;
      beats_asked_q <= '0;
    end else if (abort_i) begin
      acc_count_q   <= '0;
      beats_asked_q <= '0;
    end else begin
      acc_count_q <= count_after + (beat_valid_i ? AccCountWidth'(AxiDataWidth) : '0);
      if (state_q == StateIdle) begin
        beats_asked_q <= '0;
      end else if (beat_request_i) begin
        beats_asked_q <= beats_asked_q + 1'b1;
      end
    end
  end

  // bits above the count must read zero, so the accumulator is reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (abort_i) begin
      acc_q <= '0;
    end else begin
      acc_q <= (extract ? (acc_q >> row_need) : acc_q)
             | (beat_valid_i ? (AccBits'(beat_i) << count_after) : '0);
    end
  end

  // row pair order: subband, band, line pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_subband_q <= '0;
      next_band_q <= '0;
      next_pair_q <= '0;
      rows_done_q <= 1'b0;
    end else if (state_q == StateIdle) begin
      next_subband_q <= '0;
      next_band_q <= '0;
      next_pair_q <= '0;
      rows_done_q <= 1'b0;
    end else if (extract) begin
      if (next_pair_q != pair_last) begin
        next_pair_q <= next_pair_q + 1'b1;
      end else begin
        next_pair_q <= '0;
        if (next_band_q != band_last) begin
          next_band_q <= next_band_q + 1'b1;
        end else begin
          next_band_q <= '0;
          if (next_subband_q == SubbandWidth'(LastSubband)) begin
            rows_done_q <= 1'b1;
          end else begin
            next_subband_q <= next_subband_q + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_subband_q <= '0;
      row_band_q <= '0;
      row_pair_q <= '0;
      leaf_q <= '0;
      last_row_q <= 1'b0;
    end else if (abort_i) begin
      row_valid_q <= 1'b0;
    end else if (extract) begin
      row_valid_q <= 1'b1;
      row_subband_q <= next_subband_q;
      row_band_q <= next_band_q;
      row_pair_q <= next_pair_q;
      leaf_q <= '0;
      last_row_q <= (next_subband_q == SubbandWidth'(LastSubband))
                 && (next_band_q == band_last) && (next_pair_q == pair_last);
    end else if (row_finish) begin
      row_valid_q <= 1'b0;
    end else if (row_valid_q) begin
      leaf_q <= leaf_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (extract) begin
      row_q <= acc_q[RowPairBits-1:0];
    end
  end

  // children 0 and 1 on the even line, 2 and 3 on the odd one
  always_comb begin
    logic [4:0] child[4];
    child[0] = {1'b0, leaf_q, 1'b0};
    child[1] = {1'b0, leaf_q, 1'b1};
    child[2] = child[0] + row_width;
    child[3] = child[1] + row_width;
    for (int unsigned index = 0; index < 4; index++) begin
      leaf_word[index*StoreWidth+:StoreWidth] = row_q[child[index]*StoreWidth+:StoreWidth];
    end
  end

  // partition path interleaves band, line pair and pixel pair bits
  always_comb begin
    logic [2:0] band;
    logic [2:0] pair;
    logic [2:0] leaf;
    band = row_band_q;
    pair = row_pair_q;
    leaf = leaf_q;
    case (row_level)
      2'd3: leaf_addr = LeafAddrWidth'({row_subband_q[2:0], band[0], pair[0], leaf[0]});
      2'd2: begin
        leaf_addr = LeafAddrWidth'(64) + LeafAddrWidth'({row_subband_q - 5'd8, 6'b000000})
                  + LeafAddrWidth'({band[1], pair[1], leaf[1], band[0], pair[0], leaf[0]});
      end
      default: begin
        leaf_addr = LeafAddrWidth'(512) + LeafAddrWidth'({row_subband_q - 5'd15, 9'b0})
                  + LeafAddrWidth'({band[2], pair[2], leaf[2], band[1], pair[1], leaf[1],
                                    band[0], pair[0], leaf[0]});
      end
    endcase
  end

  always_comb begin
    fill_o = '0;
    fill_o.valid = row_valid_q;
    fill_o.kind = FillLeaf;
    fill_o.we = 1'b1;
    fill_o.addr = leaf_addr;
    fill_o.data = leaf_word;
  end

  assign fill_valid_o = row_valid_q;
  assign lane_o = job_q.lane;

  // cube control
  assign job_ready_o = (state_q == StateIdle) && lane_ready_i[job_i.lane];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      job_q   <= '0;
      error_q <= 1'b0;
    end else if (abort_i) begin
      state_q <= StateIdle;
    end else begin
      case (state_q)
        StateIdle: begin
          if (job_valid_i && job_ready_o) begin
            state_q <= StateActive;
            job_q   <= job_i;
            error_q <= 1'b0;
          end
        end
        StateActive: begin
          if (beat_valid_i && beat_error_i) error_q <= 1'b1;
          // the staging check reports a word a clock after its data
          if (beat_uncorrectable_i) error_q <= 1'b1;
          if (row_finish && last_row_q) state_q <= StateFinish;
        end
        StateFinish: begin
          if (done_ready_i) state_q <= StateIdle;
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  assign done_valid_o = (state_q == StateFinish);
  assign done_job_o = job_q;
  assign done_error_o = error_q;
  assign idle_o = (state_q == StateIdle);

`ifndef SYNTHESIS
  assert_acc_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(acc_count_q) <= AccBits)
  else $error("unpack accumulator overrun");

  assert_request_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_request_i |-> room_o)
  else $error("staging read without room");

  assert_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> state_q == StateActive)
  else $error("staging beat outside a cube");

  assert_uncorrectable_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_uncorrectable_i |-> state_q == StateActive)
  else $error("staging word check outside the cube that took it");

  assert_cube_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateFinish |-> acc_count_q == '0 && beats_asked_q == BeatCountWidth'(CubeBeats))
  else $error("cube data and row pairs out of step");
`endif

endmodule
