package tb_alloc;

  // slope bin terms of the allocation rules
  function automatic int unsigned quantized_log(input longint unsigned value);
    int unsigned position;
    int unsigned mantissa;
    position = 0;
    for (int index = 63; index >= 0; index--) begin
      if (value[index]) begin
        position = index;
        break;
      end
    end
    if (position >= 3) mantissa = int'((value >> (position - 3)) & 64'd7);
    else mantissa = int'((value << (3 - position)) & 64'd7);
    return 8 * position + mantissa;
  endfunction

  function automatic longint unsigned padded(input longint unsigned value);
    return (value + 15) & ~64'd15;
  endfunction

endpackage
