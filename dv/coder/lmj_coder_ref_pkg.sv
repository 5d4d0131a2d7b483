package lmj_coder_ref_pkg;

  typedef lmj_ac_pkg::ac_decision_t decision_t;
  typedef logic [127:0] wide_t;

  // seeded generator, identical in every simulator
  class lmj_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return int'(next() % longint'(limit));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // the coder of the algorithm chapter, one decision at a time
  class lmj_coder_model;
    int unsigned state[lmj_pkg::AcContexts];
    bit mps[lmj_pkg::AcContexts];
    longint unsigned range_value;
    longint unsigned low;
    int unsigned bits;
    bit buffered_valid;
    int unsigned buffered;
    longint unsigned pending;
    longint unsigned position;
    byte unsigned stream[$];

    longint unsigned capacity;
    longint unsigned cap;
    lmj_pkg::mode_e mode;
    bit ended;
    bit early;
    bit overflow;

    longint unsigned distortion;
    int unsigned passes;
    longint unsigned point_length[$];
    longint unsigned point_distortion[$];
    int unsigned point_passes[$];
    longint unsigned stream_length;
    int unsigned passes_coded;

    int unsigned carry_runs;
    longint unsigned longest_carry_run;
    int unsigned applied;

    function new(lmj_pkg::mode_e mode_value, longint unsigned cap_value,
                 longint unsigned slot_bytes);
      for (int index = 0; index < lmj_pkg::AcContexts; index++) begin
        state[index] = 0;
        mps[index]   = 0;
      end
      range_value = 64'hFFFF;
      low = 0;
      bits = 0;
      buffered_valid = 0;
      buffered = 0;
      pending = 0;
      position = 0;
      mode = mode_value;
      cap = cap_value;
      capacity = slot_bytes - 1024;
      ended = 0;
      early = 0;
      overflow = 0;
      distortion = 0;
      passes = 0;
      point_length.push_back(0);
      point_distortion.push_back(0);
      point_passes.push_back(0);
      stream_length = 0;
      passes_coded = 0;
      carry_runs = 0;
      longest_carry_run = 0;
      applied = 0;
    endfunction

    function void byte_out();
      longint unsigned lead;
      int unsigned carry;
      lead = low >> (bits + 8);
      low  = low & ((64'd1 << (bits + 8)) - 1);
      bits = bits - 8;
      position++;
      if (lead == 64'hFF) begin
        pending++;
        return;
      end
      carry = int'(lead >> 8);
      if (buffered_valid) stream.push_back(8'(buffered + carry));
      if (carry != 0 && pending != 0) begin
        carry_runs++;
        if (pending > longest_carry_run) longest_carry_run = pending;
      end
      for (longint unsigned count = 0; count < pending; count++) begin
        stream.push_back(8'(8'hFF + carry));
      end
      pending = 0;
      buffered = int'(lead & 64'hFF);
      buffered_valid = 1;
    endfunction

    function int unsigned zeros(longint unsigned value);
      int unsigned count;
      count = 0;
      while (count < 16 && value[15-count] == 1'b0) count++;
      return count;
    endfunction

    function void code(bit value, int unsigned context_index);
      int unsigned current;
      longint unsigned qe;
      int unsigned shift;
      current = state[context_index];
      qe = longint'(lmj_tables_pkg::AcQe[current]);
      if (value == mps[context_index]) begin
        range_value = range_value - qe;
        state[context_index] = lmj_tables_pkg::AcNextMps[current];
      end else begin
        low = low + range_value - qe;
        range_value = qe;
        if (lmj_tables_pkg::AcSwitch[current] == 1'b1) mps[context_index] = !mps[context_index];
        state[context_index] = lmj_tables_pkg::AcNextLps[current];
      end
      shift = zeros(range_value);
      range_value = (range_value << shift) & 64'hFFFF;
      low = low << shift;
      bits = bits + shift;
      if (bits >= 8) byte_out();
    endfunction

    function void bypass(bit value);
      low  = 2 * low + (value ? range_value : 0);
      bits = bits + 1;
      if (bits >= 8) byte_out();
    endfunction

    function void flush();
      low  = low << (8 - bits);
      bits = 8;
      byte_out();
      if (buffered_valid) stream.push_back(8'(buffered));
      for (longint unsigned count = 0; count < pending; count++) stream.push_back(8'hFF);
      buffered_valid = 0;
      pending = 0;
    endfunction

    function longint unsigned increment(decision_t decision);
      longint unsigned weight;
      longint unsigned value;
      weight = 0;
      if (decision.subband < 22) weight = longint'(lmj_tables_pkg::SubbandWeight[decision.subband]);
      value = 0;
      if (decision.new_significant) value += weight << (2 * decision.plane + 1);
      if (decision.refine_one) value += weight << (2 * decision.plane + 1);
      return value;
    endfunction

    // returns 1 once the cube has ended
    function bit apply(decision_t decision);
      longint unsigned start_position;
      longint unsigned length;
      if (ended) return 1;
      applied++;
      distortion += increment(decision);
      start_position = position;
      unique case (decision.kind)
        lmj_pkg::DecContext: code(decision.bit_value, decision.context_index);
        lmj_pkg::DecBypass:  bypass(decision.bit_value);
        lmj_pkg::DecPassEnd: begin
          low = (low + 64'h3FFF) & ~64'h3FFF;
          range_value = 64'h4000;
          range_value = range_value << 1;
          low = low << 1;
          bits = bits + 1;
          if (bits >= 8) byte_out();
          passes++;
        end
        default: begin
          ended = 1;
          flush();
          return 1;
        end
      endcase
      if (start_position < capacity && position >= capacity) begin
        overflow = 1;
        early = 1;
        ended = 1;
      end else if (decision.kind == lmj_pkg::DecPassEnd) begin
        length = position + 1;
        point_length.push_back(length);
        point_distortion.push_back(distortion);
        point_passes.push_back(passes);
        stream_length = length;
        passes_coded  = passes;
        if (mode == lmj_pkg::ModeFixedRate && length >= cap) begin
          early = 1;
          ended = 1;
        end
      end
      if (ended) flush();
      return ended;
    endfunction

    // upper convex hull, slopes by cross multiplication
    function void hull(output int unsigned kept[$]);
      wide_t left;
      wide_t right;
      int unsigned top;
      int unsigned prev;
      kept.delete();
      kept.push_back(0);
      for (int unsigned index = 1; index < point_length.size(); index++) begin
        top = kept[kept.size()-1];
        if (point_distortion[index] <= point_distortion[top]) continue;
        if (point_length[index] == point_length[top]) void'(kept.pop_back());
        while (kept.size() >= 2) begin
          top = kept[kept.size()-1];
          prev = kept[kept.size()-2];
          left = wide_t'(point_distortion[top] - point_distortion[prev]) *
              wide_t'(point_length[index] - point_length[top]);
          right = wide_t'(point_distortion[index] - point_distortion[top]) *
              wide_t'(point_length[top] - point_length[prev]);
          if (left <= right) void'(kept.pop_back());
          else break;
        end
        kept.push_back(index);
      end
    endfunction

    function void put_word(ref byte unsigned record[$], input longint unsigned value,
                           input int unsigned count);
      for (int unsigned index = 0; index < count; index++) begin
        record.push_back(8'(value >> (8 * index)));
      end
    endfunction

    function void hull_record(input int unsigned top_planes, input bit load_error,
                              output byte unsigned record[$]);
      int unsigned kept[$];
      hull(kept);
      record.delete();
      put_word(record, 32'h4C4D4855, 4);
      put_word(record, kept.size(), 1);
      put_word(record, top_planes, 1);
      put_word(record, passes_coded, 1);
      put_word(record, {load_error, overflow}, 1);
      put_word(record, stream_length, 4);
      put_word(record, 0, 4);
      foreach (kept[point]) begin
        put_word(record, point_length[kept[point]], 4);
        put_word(record, point_passes[kept[point]], 1);
        put_word(record, 0, 3);
        put_word(record, point_distortion[kept[point]], 8);
      end
    endfunction
  endclass

endpackage
