// Sign-reference sliding correlator: one lag energy per cycle for every rotation and TSC.
module pyr_sync_corr
  import pyr_pkg::*;
  import pyr_sync_pkg::*;
#(
    parameter  int unsigned NumAnt = 4,
    localparam int unsigned RamW   = NumRot * NumAnt * 2 * XW
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              regs_dp_clear,
    // JOB
    input  logic                              sync_corr_start,
    input  logic                              sync_corr_bank,
    input  logic [    NumTsc-1:0][RefLen-1:0] sync_corr_midambles,
    // PING-PONG BUFFER
    output logic                              corr_ram_rd_en,
    output logic [           7:0]             corr_ram_rd_addr,
    input  logic [      RamW-1:0]             ram_corr_rd_data,
    // LAG ENERGIES
    output logic                              corr_decide_valid,
    output logic [     PassW-1:0]             corr_decide_pass,
    output logic [      LagW-1:0]             corr_decide_lag,
    output logic [LagEnergyW-1:0]             corr_decide_energy
);

  localparam logic [RegionW-1:0] RegionLast = RegionW'(RegionLen - 1);
  localparam logic [RegionW-1:0] FirstLagSample = RegionW'(ShiftLen - 1);
  localparam int unsigned NumTerms = RefLen;  // 26
  localparam int unsigned NumPairs = NumTerms / 2;  // 13
  localparam int unsigned NumQuads = (NumPairs + 1) / 2;  // 7

  typedef logic signed [XW-1:0] x_t;
  typedef logic signed [CorrW-1:0] sum_t;

  // PASS SEQUENCER
  // Passes run rotation-major, TSC-minor, each reading the 96 region samples in order.
  logic               run_q;
  logic [  PassW-1:0] pass_q;
  logic [RegionW-1:0] sample_q;
  logic               bank_q;
  logic               last_read;

  assign last_read = run_q && (pass_q == PassW'(NumPasses - 1)) && (sample_q == RegionLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      pass_q   <= '0;
      sample_q <= '0;
    end else if (regs_dp_clear) begin
      run_q    <= 1'b0;
      pass_q   <= '0;
      sample_q <= '0;
    end else if (sync_corr_start) begin
      run_q    <= 1'b1;
      pass_q   <= '0;
      sample_q <= '0;
    end else if (run_q) begin
      run_q <= !last_read;
      if (sample_q == RegionLast) begin
        sample_q <= '0;
        pass_q   <= pass_q + 1'b1;
      end else begin
        sample_q <= sample_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sync_corr_start) begin
      bank_q <= sync_corr_bank;
    end
  end

  assign corr_ram_rd_en   = run_q;
  assign corr_ram_rd_addr = {bank_q, sample_q};

  // READ TAGS
  logic               read_valid_q;
  logic [  PassW-1:0] read_pass_q;
  logic [RegionW-1:0] read_sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= run_q;
    end
  end

  always_ff @(posedge clk) begin
    if (run_q) begin
      read_pass_q   <= pass_q;
      read_sample_q <= sample_q;
    end
  end

  // WINDOW SHIFT REGISTER
  // After sample n is shifted in, entry k holds sample n - 50 + k, so lag n - 50 is complete.
  x_t                window_q    [NumAnt][2][ShiftLen];
  logic              rot_sel;
  logic [RefLen-1:0] sign_q;
  logic [  PopW-1:0] pop_q;
  logic [  PopW-1:0] pop_next;
  logic [RefLen-1:0] sign_next;
  logic              win_valid_q;
  logic [ PassW-1:0] win_pass_q;
  logic [  LagW-1:0] win_lag_q;

  assign rot_sel   = read_pass_q[PassW-1];
  assign sign_next = sync_corr_midambles[read_pass_q[TscW-1:0]];

  always_comb begin
    pop_next = '0;
    for (int unsigned j = 0; j < RefLen; j++) begin
      pop_next = pop_next + PopW'(sign_next[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          for (int unsigned k = 0; k + 1 < ShiftLen; k++) begin
            window_q[a][c][k] <= window_q[a][c][k+1];
          end
          window_q[a][c][ShiftLen-1] <= x_t'(ram_corr_rd_data[((32'(rot_sel)*NumAnt+a)*2+c)*XW+:XW]);
        end
      end
    end
  end

  // The reference of a pass is taken with its first sample, before any of its lags is complete.
  always_ff @(posedge clk) begin
    if (read_valid_q && (read_sample_q == '0)) begin
      sign_q <= sign_next;
      pop_q  <= pop_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= read_valid_q && (read_sample_q >= FirstLagSample);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      win_pass_q <= read_pass_q;
      win_lag_q  <= LagW'(read_sample_q - FirstLagSample);
    end
  end

  // STAGE A: SIGNS AND TWO ADDER LEVELS
  // A minus-one reference symbol inverts the sample, and the ones missing from the
  // two's complement are added back as the reference's minus-one count in stage C.
  sum_t             quad_a  [NumAnt][2][NumQuads];
  logic [ PopW-1:0] pop_a;
  logic             valid_a;
  logic [PassW-1:0] pass_a;
  logic [ LagW-1:0] lag_a;

  always_ff @(posedge clk) begin
    if (win_valid_q) begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          for (int unsigned p = 0; p < NumQuads; p++) begin
            sum_t acc;
            x_t   term;
            acc = '0;
            for (int unsigned t = 4 * p; t < 4 * p + 4 && t < NumTerms; t++) begin
              term = window_q[a][c][2*t] ^ x_t'({XW{sign_q[t]}});
              acc  = acc + sum_t'(term);
            end
            quad_a[a][c][p] <= acc;
          end
        end
      end
      pop_a  <= pop_q;
      pass_a <= win_pass_q;
      lag_a  <= win_lag_q;
    end
  end

  // STAGE B: TWO ADDER LEVELS
  sum_t             half_b  [NumAnt][2][2];
  logic [ PopW-1:0] pop_b;
  logic             valid_b;
  logic [PassW-1:0] pass_b;
  logic [ LagW-1:0] lag_b;

  always_ff @(posedge clk) begin
    if (valid_a) begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          half_b[a][c][0] <= quad_a[a][c][0] + quad_a[a][c][1] + quad_a[a][c][2] + quad_a[a][c][3];
          half_b[a][c][1] <= quad_a[a][c][4] + quad_a[a][c][5] + quad_a[a][c][6];
        end
      end
      pop_b  <= pop_a;
      pass_b <= pass_a;
      lag_b  <= lag_a;
    end
  end

  // STAGE C: CORRELATION, SCALED FOR THE SQUARERS
  logic signed [SqInW-1:0] corr_c  [NumAnt][2];
  logic                    valid_c;
  logic        [PassW-1:0] pass_c;
  logic        [ LagW-1:0] lag_c;

  always_ff @(posedge clk) begin
    if (valid_b) begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          corr_c[a][c] <= SqInW'((half_b[a][c][0] + half_b[a][c][1] + sum_t'({1'b0, pop_b})) >>> CorrDrop);
        end
      end
      pass_c <= pass_b;
      lag_c  <= lag_b;
    end
  end

  // STAGE D: SQUARES
  logic signed [  SqW-1:0] square_d[NumAnt][2];
  logic                    valid_d;
  logic        [PassW-1:0] pass_d;
  logic        [ LagW-1:0] lag_d;

  always_ff @(posedge clk) begin
    if (valid_c) begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          square_d[a][c] <= corr_c[a][c] * corr_c[a][c];
        end
      end
      pass_d <= pass_c;
      lag_d  <= lag_c;
    end
  end

  // STAGE E: ANTENNA ENERGIES, PAIRED
  localparam int unsigned NumGroups = (NumAnt > 1) ? 2 : 1;
  localparam int unsigned PerGroup = NumAnt / NumGroups;

  logic [LagEnergyW-1:0] group_e [NumGroups];
  logic                  valid_e;
  logic [     PassW-1:0] pass_e;
  logic [      LagW-1:0] lag_e;

  always_ff @(posedge clk) begin
    if (valid_d) begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        logic [LagEnergyW-1:0] acc;
        acc = '0;
        for (int unsigned a = g * PerGroup; a < (g + 1) * PerGroup; a++) begin
          acc = acc + LagEnergyW'($unsigned(square_d[a][0])) +
              LagEnergyW'($unsigned(square_d[a][1]));
        end
        group_e[g] <= acc;
      end
      pass_e <= pass_d;
      lag_e  <= lag_d;
    end
  end

  // STAGE F: LAG ENERGY
  logic                  valid_f;
  logic [     PassW-1:0] pass_f;
  logic [      LagW-1:0] lag_f;
  logic [LagEnergyW-1:0] energy_f;

  always_ff @(posedge clk) begin
    if (valid_e) begin
      logic [LagEnergyW-1:0] acc;
      acc = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        acc = acc + group_e[g];
      end
      energy_f <= acc;
      pass_f   <= pass_e;
      lag_f    <= lag_e;
    end
  end

  // STAGE VALIDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
      valid_c <= 1'b0;
      valid_d <= 1'b0;
      valid_e <= 1'b0;
      valid_f <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
      valid_c <= 1'b0;
      valid_d <= 1'b0;
      valid_e <= 1'b0;
      valid_f <= 1'b0;
    end else begin
      valid_a <= win_valid_q;
      valid_b <= valid_a;
      valid_c <= valid_b;
      valid_d <= valid_c;
      valid_e <= valid_d;
      valid_f <= valid_e;
    end
  end

  assign corr_decide_valid  = valid_f;
  assign corr_decide_pass   = pass_f;
  assign corr_decide_lag    = lag_f;
  assign corr_decide_energy = energy_f;

endmodule
