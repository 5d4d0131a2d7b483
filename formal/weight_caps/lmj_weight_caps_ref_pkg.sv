package lmj_weight_caps_ref_pkg;

  localparam int unsigned SumWidth = 12;
  localparam int unsigned DividendWidth = 20;
  localparam int unsigned RemainderWidth = SumWidth + 1;

  typedef logic [DividendWidth-1:0] dividend_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [RemainderWidth-1:0] remainder_t;

  // one step of restoring division: the next dividend bit enters the remainder
  function automatic remainder_t divide_step(input remainder_t remainder, input logic data,
                                             input sum_t divisor);
    remainder_t trial;
    trial = {remainder[SumWidth-1:0], data};
    return (trial >= RemainderWidth'(divisor)) ? trial - RemainderWidth'(divisor) : trial;
  endfunction

  function automatic logic divide_fits(input remainder_t remainder, input logic data,
                                       input sum_t divisor);
    return {remainder[SumWidth-1:0], data} >= RemainderWidth'(divisor);
  endfunction

  function automatic dividend_t divide(input dividend_t dividend, input sum_t divisor);
    remainder_t remainder;
    dividend_t quotient;
    remainder = '0;
    for (int unsigned step = 0; step < DividendWidth; step++) begin
      quotient[DividendWidth-1-step] = divide_fits(remainder, dividend[DividendWidth-1-step],
                                                   divisor);
      remainder = divide_step(remainder, dividend[DividendWidth-1-step], divisor);
    end
    return quotient;
  endfunction

endpackage
