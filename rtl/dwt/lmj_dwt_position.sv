module lmj_dwt_position #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter int unsigned InnerCount = 1,
    parameter int unsigned SequenceLength = 8,
    parameter int unsigned GroupShift = 0,
    parameter int unsigned GroupWidth = 1,
    parameter int unsigned Lines = 32,
    localparam int unsigned InnerWidth = (InnerCount > 1) ? $clog2(InnerCount) : 1,
    localparam int unsigned SequenceWidth = $clog2(SequenceLength)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  lmj_pkg::stripe_rec_t [Cfg.record_slots-1:0] records_i,
    input  lmj_pkg::tag_t                               tag_i,
    input  logic                                        first_i,
    input  logic                                        last_i,
    input  logic                                        advance_i,
    input  logic                                        restart_i,
    output logic                                        active_o,
    output logic [InnerWidth-1:0]                       inner_o,
    output logic [SequenceWidth-1:0]                    sequence_o,
    output logic [GroupWidth-1:0]                       group_o,
    output logic [lmj_pkg::LineWidth-1:0]               line_o,
    output logic                                        sequence_end_o,
    output logic                                        stripe_end_o,
    output lmj_pkg::filter_e                            filter_o,
    output logic                                        wide_o,
    output lmj_dwt_spectral_pkg::role_e                 role_o,
    output logic                                        mirror_o,
    output logic                                        second_o,
    output logic                                        own_next_o,
    output logic                                        own_first_o,
    output logic [SequenceWidth-1:0]                    own_index_o,
    input  logic                                        tail_wide_i,
    input  logic [1:0]                                  tail_kind_i,
    output logic [SequenceWidth-1:0]                    tail_index_o
);

  import lmj_pkg::*;
  import lmj_dwt_spectral_pkg::*;

  localparam int unsigned HalfLength = SequenceLength / 2;

  localparam logic [SequenceWidth-1:0] LastIndex = SequenceWidth'(SequenceLength - 1);
  localparam logic [SequenceWidth-1:0] SecondIndex = SequenceWidth'(1);
  localparam logic [SequenceWidth-1:0] LastLowIndex = SequenceWidth'(HalfLength - 1);
  localparam logic [SequenceWidth-1:0] FirstHighIndex = SequenceWidth'(HalfLength);
  localparam logic [LineWidth-1:0] LastLine = LineWidth'(Lines - 1);

  // one bit wider, so that position 4 exists in a sequence of four
  localparam logic [SequenceWidth:0] ThirdPosition = (SequenceWidth + 1)'(2);
  localparam logic [SequenceWidth:0] FourthPosition = (SequenceWidth + 1)'(3);
  localparam logic [SequenceWidth:0] FifthPosition = (SequenceWidth + 1)'(4);
  localparam logic [SequenceWidth:0] SixthPosition = (SequenceWidth + 1)'(5);

  // pairs by which an own output trails the input pair of its slot
  localparam logic [SequenceWidth-1:0] NarrowLag = SequenceWidth'(1);
  localparam logic [SequenceWidth-1:0] WideLag = SequenceWidth'(2);

  if ((SequenceLength < 4) || (SequenceLength != (1 << SequenceWidth))) begin : gen_length_check
    $error("a lifting sequence must be a power of two of at least four samples");
  end

  logic active_q;
  logic [SequenceWidth-1:0] sequence_q;
  logic [GroupWidth-1:0] group_q;
  logic [GroupWidth-1:0] last_group_q;
  logic [LineWidth-1:0] line_q;
  tag_t stripe_tag_q;
  filter_e stripe_filter_q;
  logic inner_end;
  logic group_end;
  logic [GroupWidth-1:0] record_last_group;
  logic [SequenceWidth:0] position;
  logic [SequenceWidth:0] own_start;

  // position of the next input beat
  if (InnerCount > 1) begin : gen_inner
    localparam logic [InnerWidth-1:0] LastInner = InnerWidth'(InnerCount - 1);

    logic [InnerWidth-1:0] inner_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inner_q <= '0;
      end else if (restart_i) begin
        inner_q <= '0;
      end else if (advance_i) begin
        inner_q <= inner_end ? '0 : inner_q + 1'b1;
      end
    end

    assign inner_end = (inner_q == LastInner);
    assign inner_o   = inner_q;
  end else begin : gen_no_inner
    assign inner_end = 1'b1;
    assign inner_o   = '0;
  end

  assign sequence_end_o = inner_end && (sequence_q == LastIndex);
  assign group_end = sequence_end_o && (group_q == last_group_q);
  assign stripe_end_o = group_end && (line_q == LastLine);
  assign record_last_group = GroupWidth'((records_i[tag_i].bands >> GroupShift) - 1'b1);
  assign filter_o = active_q ? stripe_filter_q : records_i[tag_i].filter;
  assign wide_o = (filter_o == Filter97);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      sequence_q <= '0;
      group_q <= '0;
      last_group_q <= '0;
      line_q <= '0;
      stripe_tag_q <= '0;
      stripe_filter_q <= Filter53;
    end else if (restart_i) begin
      active_q <= 1'b0;
      sequence_q <= '0;
      group_q <= '0;
      line_q <= '0;
    end else if (advance_i) begin
      if (!active_q) begin
        last_group_q <= record_last_group;
        stripe_tag_q <= tag_i;
        stripe_filter_q <= filter_o;
      end
      active_q <= !stripe_end_o;
      if (inner_end) begin
        sequence_q <= sequence_q + 1'b1;
      end
      if (sequence_end_o) begin
        group_q <= group_end ? '0 : group_q + 1'b1;
      end
      if (group_end) begin
        line_q <= stripe_end_o ? '0 : line_q + 1'b1;
      end
    end
  end

  assign active_o = active_q;
  assign sequence_o = sequence_q;
  assign group_o = group_q;
  assign line_o = line_q;

  // lifting role
  always_comb begin
    if (sequence_q == '0) begin
      role_o = RoleFirstEven;
    end else if (sequence_q == SecondIndex) begin
      role_o = RoleFirstOdd;
    end else if (sequence_q == LastIndex) begin
      role_o = RoleLast;
    end else if (!sequence_q[0]) begin
      role_o = RoleEven;
    end else begin
      role_o = RoleOdd;
    end
  end

  assign position = {1'b0, sequence_q};
  assign mirror_o = (role_o == RoleEven) && (position == ThirdPosition);
  assign second_o = (position == FifthPosition) || ((role_o == RoleLast) && (SequenceLength == 4));

  // own outputs, which start one pair later for 9/7
  assign own_start = wide_o ? FifthPosition : ThirdPosition;
  assign own_next_o = (position >= own_start);
  assign own_first_o = (line_q == '0) && (group_q == '0) && (inner_o == '0)
                     && (position == own_start);

  always_comb begin
    if (role_o == RoleEven) begin
      own_index_o = (sequence_q >> 1) - (wide_o ? WideLag : NarrowLag);
    end else begin
      own_index_o = FirstHighIndex + SequenceWidth'(
          (position - (wide_o ? SixthPosition : FourthPosition)) >> 1);
    end
  end

  // tail beats, L and H of the last pair, or of the last two pairs for 9/7
  always_comb begin
    case ({tail_wide_i, tail_kind_i})
      3'b0_00: tail_index_o = LastLowIndex;
      3'b1_00: tail_index_o = LastLowIndex - 1'b1;
      3'b1_01: tail_index_o = LastIndex - 1'b1;
      3'b1_10: tail_index_o = LastLowIndex;
      default: tail_index_o = LastIndex;
    endcase
  end

`ifndef SYNTHESIS
  assert_advance_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(advance_i && restart_i))
  else $error("data beat and abort marker in one clock");

  assert_group_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> (group_q <= last_group_q))
  else $error("position beyond the stripe's last group");

  assert_in_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> (first_i == !active_q))
  else $error("first marker out of place");

  assert_in_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> (last_i == stripe_end_o))
  else $error("last marker out of place");

  assert_in_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance_i && active_q |-> (tag_i == stripe_tag_q))
  else $error("tag changed inside a stripe");

  assert_band_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance_i && !active_q |-> (records_i[tag_i].bands >= BandCountWidth'(Cfg.segment_bands))
                               && (records_i[tag_i].bands <= BandCountWidth'(Cfg.max_bands)))
  else $error("stripe band count out of range");
`endif

endmodule
