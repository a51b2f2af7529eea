// Sequential restoring divider for unsigned operands, one quotient bit per cycle.
module pyr_div_seq #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_num,
    input  logic [WIDTH-1:0] in_den,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_quot,
    output logic [WIDTH-1:0] out_rem,
    output logic             out_div_zero
);

  localparam int unsigned StepW = $clog2(WIDTH + 1);

  logic             in_fire;
  logic             busy_q;
  logic [StepW-1:0] step_q;
  logic             last_step;
  logic             done_q;
  logic [WIDTH-1:0] rem_q;
  logic [WIDTH-1:0] quot_q;
  logic [WIDTH-1:0] den_q;
  logic             div_zero_q;
  logic [  WIDTH:0] rem_shift;
  logic [  WIDTH:0] rem_trial;
  logic             trial_ok;

  // Ready is low in reset and high from the first cycle after release.
  assign in_ready  = rst_n && !busy_q;
  assign in_fire   = in_valid && in_ready;
  assign last_step = (step_q == StepW'(1));

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && last_step;
      if (in_fire) begin
        busy_q <= 1'b1;
        step_q <= StepW'(WIDTH);
      end else if (busy_q) begin
        busy_q <= !last_step;
        step_q <= step_q - 1'b1;
      end
    end
  end

  // RESTORING STEP
  // The quotient register shifts the numerator out at the top as quotient bits enter below.
  assign rem_shift = {rem_q, quot_q[WIDTH-1]};
  assign rem_trial = rem_shift - {1'b0, den_q};
  assign trial_ok  = !rem_trial[WIDTH];

  always_ff @(posedge clk) begin
    if (in_fire) begin
      rem_q      <= '0;
      quot_q     <= in_num;
      den_q      <= in_den;
      div_zero_q <= (in_den == '0);
    end else if (busy_q) begin
      rem_q  <= trial_ok ? rem_trial[WIDTH-1:0] : rem_shift[WIDTH-1:0];
      quot_q <= {quot_q[WIDTH-2:0], trial_ok};
    end
  end

  assign out_valid    = done_q;
  assign out_quot     = quot_q;
  assign out_rem      = rem_q;
  assign out_div_zero = div_zero_q;

endmodule
