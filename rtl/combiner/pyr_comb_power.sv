// Mean input power over the training vectors of a job, measured ahead of its recursion.
module pyr_comb_power
  import pyr_pkg::*;
  import pyr_comb_stage_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    // BANKS
    input  logic     [        1:0] bank_full,
    input  logic     [        1:0] bank_no_burst,
    input  logic     [        1:0] bank_release,          // the bank's job has left the stage
    input  logic                   front_bank,
    output logic                   power_bank,            // bank being measured
    input  logic     [  TapsW-1:0] power_taps,            // L of that bank's job
    input  logic     [        7:0] power_train_start,
    output logic     [        1:0] power_ok,
    output logic     [Sigma2W-1:0] power_value      [2],
    // SHARED ENGINE
    output op_req_t                req,
    input  logic                   grant,
    input  logic                   result_valid,
    input  op_tag_t                result_tag,
    input  dot_sum_t               result_sum
);

  localparam int unsigned StreamShift = $clog2(2 * NumAnt);

  // BANK CHOICE
  // The front job's bank comes first, then the next one in job order.
  logic                busy;
  logic                bank_q;
  logic                want;
  logic [         4:0] count;
  logic [  CountW-1:0] issued;
  logic [  CountW-1:0] returned;
  logic [ScaleInW-1:0] sum;
  logic                scale_start;
  logic                scale_busy;
  logic                scale_done;
  logic [ Sigma2W-1:0] scale_result;

  assign power_bank  = busy ? bank_q : (power_ok[front_bank] ? !front_bank : front_bank);
  assign want        = bank_full[power_bank] && !power_ok[power_bank] && !bank_release[power_bank];
  assign count       = train_count_of(taps_of(power_taps));
  assign scale_start = busy && !scale_busy && (returned == CountW'(count)) && (issued == returned);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      bank_q     <= 1'b0;
      issued     <= '0;
      returned   <= '0;
      scale_busy <= 1'b0;
      power_ok   <= '0;
    end else if (clear) begin
      busy       <= 1'b0;
      bank_q     <= 1'b0;
      issued     <= '0;
      returned   <= '0;
      scale_busy <= 1'b0;
      power_ok   <= '0;
    end else begin
      if (!busy) begin
        issued   <= '0;
        returned <= '0;
        if (want && bank_no_burst[power_bank]) begin
          power_ok[power_bank] <= 1'b1;
        end else if (want) begin
          busy   <= 1'b1;
          bank_q <= power_bank;
        end
      end else begin
        if (grant) issued <= issued + 1'b1;
        if (result_valid && (result_tag.kind == OP_POWER)) returned <= returned + 1'b1;
        if (scale_start) scale_busy <= 1'b1;
        if (scale_done) begin
          scale_busy       <= 1'b0;
          busy             <= 1'b0;
          power_ok[bank_q] <= 1'b1;
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (bank_release[b]) power_ok[b] <= 1'b0;
      end
    end
  end

  // READS
  always_comb begin
    req       = '0;
    req.valid = busy && (issued < CountW'(count));
    req.kind  = OP_POWER;
    req.index = issued;
    req.read  = 1'b1;
    req.entry = first_train_entry_of(power_train_start, taps_of(power_taps)) + issued;
  end

  logic unused_result;
  assign unused_result = ^{result_tag.index, result_sum.q};

  // SUM AND MEAN
  always_ff @(posedge clk) begin
    if (!busy) sum <= '0;
    else if (result_valid && (result_tag.kind == OP_POWER)) begin
      sum <= sum + ScaleInW'(unsigned'(result_sum.i));
    end
  end

  pyr_comb_scale u_scale (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .start   (scale_start),
      .in_value(sum),
      .in_recip(recip_of(count)),
      .in_shift(6'(RecipShift + StreamShift)),
      .done    (scale_done),
      .result  (scale_result)
  );

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (scale_done && (bank_q == 1'(b))) power_value[b] <= scale_result;
    end
  end

endmodule
