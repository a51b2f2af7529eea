package comb_tb_pkg;
  import pyr_pkg::*;

  localparam int unsigned MaxJobs = 256;
  localparam int unsigned Streams = 2 * MaxAnt;
  localparam int unsigned BurstWords = 2 * ZLen;
  localparam int unsigned JobFields = 39;
  localparam int unsigned WordW = 32 * MaxAnt;

  typedef struct packed {
    logic [15:0]      forget_lambda;
    logic [TapsW-1:0] taps_bank0;
    logic [TapsW-1:0] taps_bank1;
    logic [7:0]       loop_quality;
  } settings_t;

  // One job as the prefilter side saw it
  typedef struct {
    job_desc_t       desc;
    sync_result_t    sync;
    burst_meas_t     meas;
    comb_result_t    comb;
    ch_iq_t          z[ZLen];
    int              written[ZLen];
    int              writes;
    longint unsigned valid_cycle;
    longint unsigned take_cycle;
    longint unsigned pressure;       // backpressure cycles counted up to valid_cycle
  } capture_t;

  // CASE
  string casedir;
  int unsigned num_jobs;
  bit two_wave;
  bit model_target;  // cells held to the model's SINR instead of the Wiener target
  real dev_of_sigma2;
  real dev_floor;
  logic [MidambleLen-1:0] midamble[2][NumTsc];
  logic [7:0] layout[2][LayoutFields];

  // STIMULUS
  settings_t job_settings[MaxJobs];
  job_desc_t job_desc[MaxJobs];
  sync_result_t job_sync[MaxJobs];
  chan_result_t job_chan[MaxJobs];
  logic [WordW-1:0] burst_word[MaxJobs*BurstWords];
  bit job_clean[MaxJobs];
  bit job_check[MaxJobs];
  bit job_strict[MaxJobs];
  bit job_stream_hold[MaxJobs];
  bit job_low_quality[MaxJobs];
  int job_cell[MaxJobs];

  // EXPECTED
  int exp_entries[MaxJobs];
  int exp_stream[MaxJobs];
  real exp_sigma2[MaxJobs];
  real exp_c_re[MaxJobs][MaxTaps];
  real exp_c_im[MaxJobs][MaxTaps];
  real exp_z_re[MaxJobs][ZLen];
  real exp_z_im[MaxJobs][ZLen];

  // TWO-WAVE FIGURES
  real sinr_wiener[MaxJobs];
  real sinr_model[MaxJobs];
  real sinr_train[MaxJobs];
  real sinr_all_taps_gap[MaxJobs];
  real a_sig_re[MaxJobs][Streams][Streams];
  real a_sig_im[MaxJobs][Streams][Streams];
  real a_in_re[MaxJobs][Streams][Streams];
  real a_in_im[MaxJobs][Streams][Streams];
  real g_re[MaxJobs][Streams][ZLen];
  real g_im[MaxJobs][Streams][ZLen];

  function automatic int taps_of(input logic [TapsW-1:0] code);
    return (code == 0) ? MaxTaps : int'(code);
  endfunction

  // Training symbol k (0 to 25) of a table entry, +1 or -1
  function automatic int training_symbol(input int bank, input int tsc, input int k);
    return midamble[bank][tsc][k] ? -1 : 1;
  endfunction

  function automatic int open_case(input string name);
    int fd;
    fd = $fopen({casedir, "/", name}, "r");
    if (fd == 0) $fatal(1, "comb_tb_pkg: no %s in %s", name, casedir);
    return fd;
  endfunction

  task automatic read_tables();
    int fd;
    logic [31:0] value;
    fd = open_case("tables.txt");
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < NumTsc; t++) begin
        void'($fscanf(fd, "%h", value));
        midamble[b][t] = value[MidambleLen-1:0];
      end
    end
    for (int b = 0; b < 2; b++) begin
      for (int f = 0; f < LayoutFields; f++) begin
        void'($fscanf(fd, "%h", value));
        layout[b][f] = value[7:0];
      end
    end
    $fclose(fd);
  endtask

  task automatic read_jobs();
    int fd;
    logic [63:0] f[JobFields];
    fd = open_case("jobs.txt");
    for (int j = 0; j < num_jobs; j++) begin
      for (int k = 0; k < JobFields; k++) begin
        if ($fscanf(fd, "%h", f[k]) != 1) $fatal(1, "comb_tb_pkg: jobs.txt ends at job %0d", j);
      end
      job_settings[j].forget_lambda = f[0][15:0];
      job_settings[j].taps_bank0 = f[1][TapsW-1:0];
      job_settings[j].taps_bank1 = f[2][TapsW-1:0];
      job_settings[j].loop_quality = f[3][7:0];
      job_desc[j] = '0;
      job_desc[j].region.buffer = f[4][0];
      job_desc[j].region.carrier = CarrierW'(f[5]);
      job_desc[j].carrier = CarrierW'(f[5]);
      job_desc[j].frame = FrameW'(f[6]);
      job_desc[j].slot = SlotW'(f[7]);
      job_desc[j].length = WinAddrW'(f[8]);
      job_desc[j].nominal = WinAddrW'(f[9]);
      job_desc[j].half_sample = f[10][0];
      job_desc[j].guard_open = WinAddrW'(f[11]);
      job_desc[j].guard_close = WinAddrW'(f[12]);
      job_desc[j].timestamp = f[13];
      job_desc[j].gain = GainW'(f[14]);
      job_desc[j].clip_count = ClipW'(f[15]);
      job_desc[j].power = PowerW'(f[16]);
      job_desc[j].nco_freq = NcoW'(f[17]);
      job_desc[j].table_bank = f[18][0];
      job_desc[j].num_taps = TapsW'(f[19]);
      job_desc[j].ring = RingW'(f[20]);
      job_desc[j].settings_changed = f[21][0];
      job_sync[j] = '0;
      job_sync[j].no_burst = f[22][0];
      job_sync[j].ambiguous = f[23][0];
      job_sync[j].modulation = modulation_e'(f[24][0]);
      job_sync[j].tsc = TscW'(f[25]);
      job_sync[j].mid_start = WinAddrW'(f[26]);
      job_sync[j].timing = TimeW'(f[27]);
      job_sync[j].peak_energy = EnergyW'(f[28]);
      job_sync[j].region_energy = EnergyW'(f[29]);
      job_chan[j] = '0;
      job_chan[j].snr_db = DbW'(f[30]);
      job_chan[j].cir_db = DbW'(f[31]);
      job_chan[j].freq_error = NcoW'(f[32]);
      job_clean[j] = f[33][0];
      job_check[j] = f[34][0];
      job_strict[j] = f[35][0];
      job_stream_hold[j] = f[36][0];
      job_cell[j] = (f[37][3:0] == 4'hf) ? -1 : int'(f[37][3:0]);
      job_low_quality[j] = f[38][0];
    end
    $fclose(fd);
  endtask

  task automatic read_channels();
    int fd;
    logic [31:0] value_i;
    logic [31:0] value_q;
    fd = open_case("chan.txt");
    for (int j = 0; j < num_jobs; j++) begin
      for (int s = 0; s < MaxStreams; s++) begin
        for (int k = 0; k < MaxTaps; k++) begin
          void'($fscanf(fd, "%h %h", value_i, value_q));
          job_chan[j].h[s][k].i = ChW'(value_i);
          job_chan[j].h[s][k].q = ChW'(value_q);
        end
      end
      for (int s = 0; s < MaxStreams; s++) begin
        void'($fscanf(fd, "%h", value_i));
        job_chan[j].noise[s] = value_i;
      end
      for (int e = 0; e < CovEntries; e++) begin
        if ($fscanf(fd, "%h %h", value_i, value_q) != 2) begin
          $fatal(1, "comb_tb_pkg: chan.txt ends at job %0d", j);
        end
        job_chan[j].covariance[e].i = ChW'(value_i);
        job_chan[j].covariance[e].q = ChW'(value_q);
      end
      if ($fscanf(fd, "%h", value_i) != 1) begin
        $fatal(1, "comb_tb_pkg: chan.txt has no covariance exponent for job %0d", j);
      end
      job_chan[j].cov_exp = CovExpW'(value_i);
    end
    $fclose(fd);
  endtask

  task automatic read_expected();
    int fd;
    fd = open_case("expect.txt");
    for (int j = 0; j < num_jobs; j++) begin
      void'($fscanf(fd, "%d %d %f", exp_entries[j], exp_stream[j], exp_sigma2[j]));
      for (int k = 0; k < MaxTaps; k++) void'($fscanf(fd, "%f %f", exp_c_re[j][k], exp_c_im[j][k]));
      for (int e = 0; e < ZLen; e++) begin
        if ($fscanf(fd, "%f %f", exp_z_re[j][e], exp_z_im[j][e]) != 2) begin
          $fatal(1, "comb_tb_pkg: expect.txt ends at job %0d", j);
        end
      end
    end
    $fclose(fd);
  endtask

  task automatic read_sinr();
    int fd;
    int cell_index;
    fd = open_case("sinr.txt");
    for (int j = 0; j < num_jobs; j++) begin
      void'($fscanf(
          fd,
          "%d %f %f %f %f",
          cell_index,
          sinr_wiener[j],
          sinr_model[j],
          sinr_train[j],
          sinr_all_taps_gap[j]
      ));
      for (int r = 0; r < Streams; r++) begin
        for (int c = 0; c < Streams; c++)
        void'($fscanf(fd, "%f %f", a_sig_re[j][r][c], a_sig_im[j][r][c]));
      end
      for (int r = 0; r < Streams; r++) begin
        for (int c = 0; c < Streams; c++)
        void'($fscanf(fd, "%f %f", a_in_re[j][r][c], a_in_im[j][r][c]));
      end
      for (int s = 0; s < Streams; s++) begin
        for (int e = 0; e < ZLen; e++) begin
          if ($fscanf(fd, "%f %f", g_re[j][s][e], g_im[j][s][e]) != 2) begin
            $fatal(1, "comb_tb_pkg: sinr.txt ends at job %0d", j);
          end
        end
      end
    end
    $fclose(fd);
  endtask

  task automatic load_case();
    int fd;
    int flag;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "comb_tb_pkg: +casedir is missing");
    fd = open_case("meta.txt");
    void'($fscanf(fd, "%d %d %f %f", num_jobs, flag, dev_of_sigma2, dev_floor));
    $fclose(fd);
    two_wave = (flag != 0);
    model_target = (flag == 2);
    if (num_jobs == 0 || num_jobs > MaxJobs) $fatal(1, "comb_tb_pkg: %0d jobs", num_jobs);
    read_tables();
    read_jobs();
    read_channels();
    read_expected();
    if (two_wave) read_sinr();
    $readmemh({casedir, "/buffer.hex"}, burst_word, 0, num_jobs * BurstWords - 1);
  endtask

endpackage
