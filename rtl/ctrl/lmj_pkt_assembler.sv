module lmj_pkt_assembler #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter int unsigned InfoDepth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       info_valid_i,
    output logic                       info_ready_o,
    input  lmj_pkt_pkg::packet_info_t  info_i,
    input  logic                       read_valid_i,
    output logic                       read_ready_o,
    input  lmj_pkt_pkg::read_beat_t    read_i,
    input  logic                       read_ecc_error_i,
    output logic                       word_valid_o,
    input  logic                       word_ready_i,
    output lmj_pkt_pkg::word_t         word_o,
    output logic                       trailer_valid_o,
    output lmj_pkt_pkg::trailer_info_t trailer_o,
    output lmj_pkg::tag_t              tag_o,
    output logic                       idle_o
);

  import lmj_pkt_pkg::*;

  localparam logic [31:0] EngineId = Cfg.engine_id;
  localparam int unsigned InfoCountWidth = $clog2(InfoDepth + 1);

  typedef enum logic [1:0] {
    StateIdle,
    StateHull,
    StateHead,
    StatePayload
  } state_e;

  // packets announced by the reader
  logic info_valid;
  logic info_pop;
  packet_info_t info_head;
  logic [InfoCountWidth-1:0] info_count;

  lmj_fifo #(
      .T    (packet_info_t),
      .Depth(InfoDepth)
  ) u_info (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (info_valid_i),
      .in_ready_o (info_ready_o),
      .in_data_i  (info_i),
      .out_valid_o(info_valid),
      .out_ready_i(info_pop || flush_i),
      .out_data_o (info_head),
      .count_o    (info_count)
  );

  state_e state_q;
  packet_info_t info_q;
  word_count_t words_left_q;
  logic hull_overflow_q;
  logic hull_lpddr_error_q;
  logic read_error_q;
  logic ecc_error_q;

  // hull record header
  logic [7:0] hull_passes;
  logic [7:0] hull_flags;

  assign hull_passes = read_i.data[55:48];
  assign hull_flags  = read_i.data[63:56];

  // header words
  word_t header_first;
  word_t header_second;
  header_flags_t header_flags;

  always_comb begin
    header_flags = info_q.header_flags;
    header_flags.saturated = info_q.header_flags.saturated;
    header_flags.slot_overflow = info_q.header_flags.slot_overflow || hull_overflow_q;
  end

  assign header_first = {
    6'b00_0000,
    info_q.weight,
    hull_passes,
    8'(info_q.top_planes),
    3'b000,
    info_q.filter,
    2'b00,
    info_q.mode,
    info_q.cube,
    info_q.stripe,
    info_q.job,
    EngineId,
    PacketMagic
  };

  assign header_second = {
    24'h00_0000,
    header_flags,
    info_q.stream_bytes,
    info_q.payload_bytes,
    16'h0000,
    16'(info_q.bands)
  };

  // zero padding after the last payload byte
  logic [WordShift-1:0] tail_bytes;
  logic last_payload;
  word_t payload_word;

  assign tail_bytes   = info_q.payload_bytes[WordShift-1:0];
  assign last_payload = (words_left_q == word_count_t'(1));

  always_comb begin
    payload_word = read_i.data;
    if (last_payload && tail_bytes != '0) begin
      for (int unsigned index = 0; index < WordBytes; index++) begin
        if (index >= 32'(tail_bytes)) payload_word[8*index+:8] = 8'h00;
      end
    end
  end

  // trailer fields, closed with the packet's last word
  logic word_fire;
  logic last_word;
  logic read_taken;

  assign read_taken = (state_q == StateHull || state_q == StatePayload) && word_fire;

  always_comb begin
    trailer_o = '{payload_bytes: info_q.payload_bytes, flags: info_q.trailer_flags};
    trailer_o.flags.read_error = info_q.trailer_flags.read_error || read_error_q
                               || (read_taken && read_i.error);
    trailer_o.flags.ecc_error = info_q.trailer_flags.ecc_error || ecc_error_q
                              || (read_taken && read_ecc_error_i);
    trailer_o.flags.cube_lpddr_error = info_q.trailer_flags.cube_lpddr_error || hull_lpddr_error_q;
  end

  // word mux
  always_comb begin
    word_valid_o = 1'b0;
    word_o = header_second;
    read_ready_o = 1'b0;
    case (state_q)
      StateHull: begin
        word_valid_o = read_valid_i;
        word_o = header_first;
        read_ready_o = word_ready_i;
      end
      StateHead: begin
        word_valid_o = 1'b1;
        word_o = header_second;
      end
      StatePayload: begin
        word_valid_o = read_valid_i;
        word_o = payload_word;
        read_ready_o = word_ready_i;
      end
      StateIdle: ;
      default:   ;
    endcase
  end

  assign word_fire = word_valid_o && word_ready_i;
  assign last_word = (state_q == StateHead && words_left_q == '0)
                   || (state_q == StatePayload && last_payload);
  assign trailer_valid_o = word_fire && last_word;
  assign tag_o = info_q.tag;
  assign info_pop = (state_q == StateIdle) && info_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      info_q <= '0;
      words_left_q <= '0;
      hull_overflow_q <= 1'b0;
      hull_lpddr_error_q <= 1'b0;
      read_error_q <= 1'b0;
      ecc_error_q <= 1'b0;
    end else if (flush_i) begin
      state_q <= StateIdle;
    end else begin
      case (state_q)
        StateIdle: begin
          if (info_pop) begin
            info_q <= info_head;
            words_left_q <= info_head.payload_words;
            hull_overflow_q <= 1'b0;
            hull_lpddr_error_q <= 1'b0;
            read_error_q <= 1'b0;
            ecc_error_q <= 1'b0;
            state_q <= StateHull;
          end
        end

        StateHull: begin
          if (word_fire) begin
            hull_overflow_q <= hull_flags[0];
            hull_lpddr_error_q <= hull_flags[1];
            read_error_q <= read_i.error;
            ecc_error_q <= read_ecc_error_i;
            state_q <= StateHead;
          end
        end

        StateHead: begin
          if (word_fire) begin
            state_q <= (words_left_q == '0) ? StateIdle : StatePayload;
          end
        end

        StatePayload: begin
          if (word_fire) begin
            read_error_q <= read_error_q || read_i.error;
            ecc_error_q  <= ecc_error_q || read_ecc_error_i;
            words_left_q <= words_left_q - 1'b1;
            if (last_payload) begin
              state_q <= StateIdle;
            end
          end
        end

        default: state_q <= StateIdle;
      endcase
    end
  end

  assign idle_o = (state_q == StateIdle) && (info_count == '0);

  logic unused_fields;
  assign unused_fields = ^{info_q.payload_words, hull_flags[7:2]};

`ifndef SYNTHESIS
  assert_word_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    word_valid_o && !word_ready_i |=> $stable(
      word_o
  ) || !word_valid_o)
  else $error("packet word changed while stalled");
`endif

endmodule
