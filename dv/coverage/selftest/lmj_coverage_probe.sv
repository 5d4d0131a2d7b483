module lmj_coverage_probe;

  typedef enum logic [1:0] {
    StateIdle,
    StateRun,
    StateStop
  } state_e;

  logic clk;
  logic [2:0] step;
  logic [3:0] value;
  logic [3:0] limit;
  state_e state;

  always_comb begin
    value = 4'd0;
    case (step)
      3'd0: value = 4'd1;
      3'd1: value = 4'd2;
      3'd6: value = 4'd7;  // missed line case
      default: value = 4'd9;
    endcase
  end

  assign limit = (step < 3'd7) ? 4'd5 : 4'd6;  // missed cond_else

  always @(posedge clk) begin
    if (step != 3'd7) begin  // missed else
      step <= step + 3'd1;
    end
    if (step == 3'd5) begin  // missed line if
      step <= 3'd0;  // missed line
      $display("never here");  // missed line
    end
    case (state)
      StateIdle: state <= StateRun;
      StateRun:  state <= StateStop;
      StateStop: state <= StateIdle;
      default:   state <= StateIdle;  // excluded
    endcase
  end

  initial begin
    clk   = 1'b0;
    step  = 3'd0;
    state = StateIdle;
    while (step != 3'd4) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end
    $display("value %0d limit %0d", value, limit);
    $finish;
  end

endmodule
