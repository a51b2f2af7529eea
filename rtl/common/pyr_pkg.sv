// Shared sizes and the types that pass between units.
package pyr_pkg;

  // BUILD LIMITS
  localparam int unsigned MaxAnt = 4;
  localparam int unsigned MaxStreams = 2 * MaxAnt;  // antenna x T/2 phase
  localparam int unsigned NumCarriers = 35;
  localparam int unsigned CarrierW = 6;
  localparam int unsigned NumBins = 64;
  localparam int unsigned BinW = 6;
  localparam int unsigned LoopCountW = 7;  // frequency loop acquisition count
  localparam int unsigned NumRings = 4;
  localparam int unsigned RingW = 2;

  // SAMPLE FORMATS
  localparam int unsigned InIqW = 16;  // antenna input
  localparam int unsigned IqW = 12;  // channelizer output onward
  localparam int unsigned ChW = 16;  // channel taps and 1 sps burst samples
  localparam int unsigned ChFrac = 3;  // fraction bits of ChW values on the IqW scale

  // TDMA FRAME MODEL
  localparam int unsigned SlotsPerFrame = 8;
  localparam int unsigned SlotW = 3;
  localparam int unsigned FrameW = 22;
  localparam int unsigned QsymPerSlot = 625;
  localparam int unsigned QsymPerFrame = 5000;
  localparam int unsigned QsymW = 13;
  localparam int unsigned QsymSlotW = 10;
  localparam int unsigned GuardPointDefault = 616;
  localparam int unsigned WinMaxSamples = 376;
  localparam int unsigned WinAddrW = 9;
  localparam int unsigned WinPreDefault = 20;  // symbols before the nominal slot start
  localparam int unsigned WinLenDefault = 188;  // symbols
  localparam int unsigned TimestampW = 64;
  localparam int unsigned FrameSamplesW = 5;  // 32 joined samples per bank frame
  localparam int unsigned BankFrameW = TimestampW - FrameSamplesW;
  localparam int unsigned FrameTagW = 3;  // bank frame number mod 8, carried with each word

  // Front-end strobes are issued ahead of the guard point by these leads so that
  // the change reaches the resampler output at the guard point in signal time.
  localparam int unsigned LeadChanQsym = 24;
  localparam int unsigned LeadNcoQsym = 16;
  localparam int unsigned LeadResampQsym = 4;

  // BURST TABLES
  localparam int unsigned NumTsc = 8;
  localparam int unsigned TscW = 3;
  localparam int unsigned MidambleLen = 26;
  localparam int unsigned MaxTaps = 7;
  localparam int unsigned TapsW = 3;
  localparam int unsigned StartsW = 4;  // candidate LS window starts after the first, 0 to 2 MaxTaps - 1
  localparam int unsigned PinvW = 16;  // pseudo-inverse entry, signed Q1.15
  localparam int unsigned PinvAddrW = 12;  // {bank, tsc[2:0], tap[2:0], index[4:0]}
  localparam int unsigned BurstSymbols = 148;
  localparam int unsigned SymW = 8;  // symbol index in a burst
  localparam int unsigned MaxDataSymbols = 116;
  localparam int unsigned MaxSoftBits = 3 * MaxDataSymbols;
  localparam int unsigned SoftW = 6;
  localparam int unsigned LayoutFields = 6;
  localparam int unsigned ProtoTaps = 768;
  localparam int unsigned ProtoW = 18;
  localparam int unsigned ProtoAddrW = 10;

  // LOOPS, GAIN AND MEASUREMENTS
  localparam int unsigned NcoW = 32;  // phase and frequency words, 2^32 per cycle at 400 kS/s
  localparam int unsigned GainW = 7;  // AGC gain code, 0.5 dB per step
  localparam int unsigned ClipW = 9;
  localparam int unsigned PowerW = 32;  // mean |x|^2 over the slot, IqW scale, 8 fraction bits
  localparam int unsigned TimeW = 16;  // signed, 1/256 sample at 2 sps
  localparam int unsigned DbW = 16;  // signed, 1/64 dB
  localparam int unsigned EnergyW = 40;
  localparam int unsigned Sigma2W = 32;  // noise power, ChW scale squared
  localparam int unsigned CovExpW = 5;  // block exponent of the covariance sums

  // TYPES: SAMPLES
  typedef enum logic {
    MOD_GMSK = 1'b0,
    MOD_8PSK = 1'b1
  } modulation_e;

  typedef struct packed {
    logic signed [InIqW-1:0] q;
    logic signed [InIqW-1:0] i;
  } in_iq_t;

  typedef struct packed {
    logic signed [IqW-1:0] q;
    logic signed [IqW-1:0] i;
  } iq_t;

  typedef struct packed {
    logic signed [ChW-1:0] q;
    logic signed [ChW-1:0] i;
  } ch_iq_t;

  typedef iq_t [MaxAnt-1:0] ant_iq_t;

  // One carrier sample for every antenna. Unused antennas of a build are zero.
  typedef struct packed {
    logic [FrameTagW-1:0] frame_tag;  // bank frame of the word, or of its newest tap
    logic [CarrierW-1:0]  carrier;
    logic                 clipped;  // a sample of this word saturated in the AGC
    ant_iq_t              sample;
  } carrier_word_t;

  // TYPES: SETTINGS
  typedef struct packed {
    logic [3:0]          loop_acq_kp_shift;  // frequency loop acquisition gain 2^-n
    logic [LoopCountW-1:0] loop_acq_count;  // estimates applied with the acquisition gain
    logic [3:0]          loop_ki_shift;  // frequency loop integral gain 2^-n
    logic [3:0]          loop_kp_shift;  // frequency loop proportional gain 2^-n
    logic [RingW-1:0]    ring;
    logic [SlotsPerFrame-1:0] slot_mask;
    logic                frame_load;  // load frame_number at the commit
    logic [FrameW-1:0]   frame_number;
    logic [QsymW-1:0]    frame_offset;
    logic [NcoW-1:0]     nco_freq;
    logic [BinW-1:0]     bin;
    logic                enable;
  } carrier_settings_t;

  typedef struct packed {
    logic [15:0]           forget_lambda;  // Q0.16, 1.0 written as 0
    logic [7:0]            soft_scale;  // K of the soft-bit scaling
    logic [7:0]            loop_quality;  // minimum SNR for loop updates, 1/4 dB
    logic [7:0]            ambiguity_ratio;  // far excess against the best window, in 1/512
    logic [7:0]            noburst_ratio;  // Q0.8 of the region energy
    logic [3:0]            timing_gain_shift;
    logic [7:0]            timing_ramp_max;  // 1/256 sample per resampled sample
    logic [QsymSlotW-1:0]  guard_point;
    logic [7:0]            win_len;  // symbols
    logic [4:0]            win_pre;  // symbols
    logic                  agc_enable;
    logic [3:0]            agc_step;  // gain codes per frame at most
    logic [7:0]            agc_target;  // 0.5 dB below full scale
    logic [GainW-1:0]      agc_fixed_gain;  // used while agc_enable is low
    logic [TapsW-1:0]      num_taps_bank1;
    logic [TapsW-1:0]      num_taps_bank0;
    logic                  table_bank;
    logic                  enable;
  } global_config_t;

  // TYPES: FRONT-END EVENTS
  typedef struct packed {
    logic [CarrierW-1:0] carrier;
    logic [FrameW-1:0]   frame;  // frame of the slot that starts after the strobe
    logic [SlotW-1:0]    slot;  // slot that starts after the strobe
    logic [GainW-1:0]    gain;  // AGC gain for that slot
    logic                boundary;  // the strobe before slot 0, front-end settings switch
  } guard_strobe_t;

  typedef struct packed {
    logic [CarrierW-1:0]   carrier;
    logic [FrameW-1:0]     frame;  // burst s
    logic [SlotW-1:0]      slot;
    logic signed [NcoW-1:0] error;  // NCO word units
  } freq_estimate_t;

  typedef struct packed {
    logic [CarrierW-1:0]   carrier;
    logic [FrameW-1:0]     frame;
    logic [SlotW-1:0]      slot;
    logic signed [TimeW-1:0] error;  // 1/256 sample at 2 sps, positive is late
  } timing_estimate_t;

  // TYPES: BURST MEMORY
  typedef struct packed {
    logic                buffer;  // 0: A (even slots), 1: B (odd slots)
    logic [CarrierW-1:0] carrier;
  } region_t;

  typedef struct packed {
    region_t             region;
    logic [WinAddrW-1:0] addr;
  } bmem_read_t;

  // TYPES: JOB DESCRIPTOR
  typedef struct packed {
    region_t                 region;  // also the release token
    logic [CarrierW-1:0]     carrier;
    logic [FrameW-1:0]       frame;
    logic [SlotW-1:0]        slot;
    logic [WinAddrW-1:0]     length;  // samples in the window
    logic [WinAddrW-1:0]     nominal;  // window sample of the nominal burst start
    logic                    half_sample;  // slot start rounded down by half a sample
    logic [WinAddrW-1:0]     guard_open;  // window sample of the strobe that starts the slot
    logic [WinAddrW-1:0]     guard_close;  // window sample of the strobe that ends the slot
    logic [TimestampW-1:0]   timestamp;  // input sample count of the first window sample
    logic [GainW-1:0]        gain;  // applied between the slot's guard strobes
    logic [ClipW-1:0]        clip_count;
    logic [PowerW-1:0]       power;
    logic [NcoW-1:0]         nco_freq;  // NCO word in force for the slot
    logic                    table_bank;
    logic [TapsW-1:0]        num_taps;
    logic [RingW-1:0]        ring;
    logic                    settings_changed;  // first window after a commit
    logic                    stall;  // the window spans an input stall
  } job_desc_t;

  // TYPES: STAGE RESULTS
  typedef struct packed {
    logic                no_burst;
    logic                ambiguous;
    modulation_e         modulation;
    logic [TscW-1:0]     tsc;
    logic [WinAddrW-1:0] mid_start;  // window sample of training symbol L - 1, phase 0
    logic signed [TimeW-1:0] timing;  // peak position against nominal, 1/256 sample
    logic [EnergyW-1:0]  peak_energy;
    logic [EnergyW-1:0]  region_energy;
  } sync_result_t;

  typedef ch_iq_t [MaxTaps-1:0] taps_t;

  localparam int unsigned CovEntries = MaxStreams * (MaxStreams + 1) / 2;

  // The exponent sits above the taps, so the other fields keep their bit positions.
  typedef struct packed {
    logic [CovExpW-1:0]                  cov_exp;  // covariance = mantissa * 2^cov_exp
    taps_t [MaxStreams-1:0]              h;  // stream = 2 * antenna + phase
    logic [MaxStreams-1:0][Sigma2W-1:0]  noise;  // residual power per stream
    ch_iq_t [CovEntries-1:0]             covariance;  // sums over N, upper triangle, row major
    logic signed [DbW-1:0]               snr_db;
    logic signed [DbW-1:0]               cir_db;
    logic signed [NcoW-1:0]              freq_error;
  } chan_result_t;

  // Measurements that travel with the job after the channel estimator.
  typedef struct packed {
    logic signed [DbW-1:0]  snr_db;
    logic signed [DbW-1:0]  cir_db;
    logic signed [DbW-1:0]  noise_db;
    logic signed [NcoW-1:0] freq_error;
    logic                   low_quality;  // below SYNC.loop_quality, loops not updated
  } burst_meas_t;

  // Symbol-spaced burst buffer: entry 0 is burst symbol -ZPad.
  localparam int unsigned ZPad = 16;
  localparam int unsigned ZLen = BurstSymbols + 2 * ZPad;
  localparam int unsigned ZAddrW = 8;

  typedef struct packed {
    taps_t               c;  // combined channel at 1 sps
    logic [Sigma2W-1:0]  sigma2;
    logic [2:0]          stream;  // MON1: selected stream, MON4: reference stream
  } comb_result_t;

  typedef struct packed {
    taps_t               b_right;  // shortened channel, right half forward
    taps_t               b_left;  // shortened channel, left half backward
    logic [Sigma2W-1:0]  sigma2;  // noise after the prefilter
  } pre_result_t;

  localparam int unsigned MetricW = 20;
  localparam int unsigned MaxStates = 8;

  // One equalized symbol, both halves in burst order after the demapper's reorder.
  typedef struct packed {
    logic [SymW-1:0]                   index;  // symbol number in the burst
    logic [2:0]                        decision;  // constellation point, GMSK uses bit 0
    logic [MaxStates-1:0][MetricW-1:0] metric;  // hypothesis metrics, best is 0
    logic [MetricW-1:0]                error;  // squared error for EVM
  } eq_symbol_t;

  // TYPES: RECORD
  localparam int unsigned RecordHeaderBytes = 64;
  localparam int unsigned RecordMaxBytes = RecordHeaderBytes + 352;
  localparam int unsigned RecWordW = 128;
  localparam int unsigned RecLenW = 9;  // record length in bytes / 16, up to 26

  // Byte 0 of the header is bits [7:0], so fields are declared from the last byte down.
  typedef struct packed {
    logic [31:0]             reserved_60;
    logic [31:0]             reserved_56;
    logic [31:0]             reserved_52;
    logic [15:0]             reserved_50;
    logic [15:0]             soft_bits;  // byte 48
    logic signed [DbW-1:0]   noise_db;  // byte 46
    logic signed [DbW-1:0]   power_db;  // byte 44
    logic signed [DbW-1:0]   evm_db;  // byte 42
    logic signed [DbW-1:0]   cir_db;  // byte 40
    logic signed [DbW-1:0]   snr_db;  // byte 38
    logic signed [TimeW-1:0] timing;  // byte 36
    logic signed [NcoW-1:0]  freq_error;  // byte 32
    logic [NcoW-1:0]         nco_freq;  // byte 28
    logic [TimestampW-1:0]   timestamp;  // byte 20
    logic [31:0]             seq_number;  // byte 16, per carrier
    logic [15:0]             clip_count;  // byte 14
    logic [7:0]              training_errors;  // byte 13
    logic [7:0]              gain;  // byte 12
    logic [7:0]              flags;  // byte 11
    logic [7:0]              tsc_modulation;  // byte 10: [2:0] tsc, [4] 8PSK, [6:5] ring
    logic [7:0]              num_taps;  // byte 9
    logic [7:0]              slot;  // byte 8
    logic [31:0]             frame;  // byte 4
    logic [7:0]              carrier;  // byte 3
    logic [7:0]              version;  // byte 2
    logic [15:0]             length;  // byte 0, whole record in bytes
  } record_header_t;

  localparam int unsigned FlagNoBurst = 0;
  localparam int unsigned FlagAmbiguous = 1;
  localparam int unsigned FlagClipped = 2;
  localparam int unsigned FlagSettingsChanged = 3;
  localparam int unsigned FlagLoopUpdated = 4;
  localparam int unsigned FlagLowQuality = 5;
  localparam int unsigned FlagStall = 6;
  localparam logic [7:0] RecordVersion = 8'h01;

  // Record words to the output, 16 bytes each, header first.
  typedef struct packed {
    logic [RecWordW-1:0] data;
    logic                last;
    logic [RingW-1:0]    ring;
    logic [CarrierW-1:0] carrier;
  } rec_word_t;

endpackage
