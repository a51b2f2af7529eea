// Types and constants shared by the blocks of the slot scheduler.
package pyr_sched_pkg;
  import pyr_pkg::*;

  // SIZES
  localparam int unsigned NumBuffers = 2;
  localparam int unsigned NumRegions = NumBuffers * NumCarriers;
  localparam int unsigned RegionIndexW = $clog2(NumRegions);
  localparam int unsigned RegionWords = NumCarriers * WinMaxSamples;
  localparam int unsigned BufAddrW = $clog2(RegionWords);
  localparam int unsigned WinMaxSymbols = WinMaxSamples / 2;
  localparam int unsigned SampleW = 2 * IqW;
  localparam int unsigned WordPowerW = 2 * IqW + 2;  // |x|^2 of one word, all antennas
  localparam int unsigned AccW = 34;  // |x|^2 summed over a window
  localparam int unsigned SkipW = 4;
  localparam int unsigned NumClients = 3;
  localparam int unsigned NumStrobes = 3;  // channelizer, NCO, resampler
  localparam int unsigned TakeHistory = 5;  // cycles a take is forwarded to younger words

  // QUARTER-SYMBOL CONSTANTS
  localparam logic [QsymW-1:0] QsymLast = QsymW'(QsymPerFrame - 1);
  localparam logic [QsymW-1:0] QsymHalfFrame = QsymW'(QsymPerFrame / 2);
  localparam logic [QsymW-1:0] QsymWordStep = QsymW'(2);
  localparam logic [QsymW-1:0] QsymLastWord = QsymW'(QsymPerFrame - 2);
  localparam int unsigned GuardMin = LeadChanQsym;
  localparam int unsigned GuardMax = QsymPerSlot - 1;

  typedef enum logic [1:0] {
    REGION_FREE = 2'd0,
    REGION_OPEN = 2'd1,
    REGION_BUSY = 2'd2
  } region_state_e;

  // One slot-relative point covered by a word
  typedef struct packed {
    logic             hit;
    logic [SlotW-1:0] slot;
    logic             half;  // the point lies one quarter symbol after the word
  } point_t;

  // Every point a word covers under one frame offset
  typedef struct packed {
    logic             decision;
    logic             decision_zone;  // at or after the decision point
    logic             wrap;
    logic [SlotW-1:0] word_slot;
    point_t           window;
    point_t           chan;
    point_t           nco;
    point_t           resamp;
    logic [SlotW-1:0] window_zone;    // slot whose point of each kind the word is at or after
    logic [SlotW-1:0] chan_zone;
    logic [SlotW-1:0] nco_zone;
    logic [SlotW-1:0] resamp_zone;
  } word_points_t;

  // Window geometry in window samples
  typedef struct packed {
    logic [WinAddrW-1:0] length;
    logic [WinAddrW-1:0] nominal;
    logic [WinAddrW-1:0] guard_open;
    logic [WinAddrW-1:0] guard_close;
  } window_geometry_t;

  // Values derived once from the global register fields
  typedef struct packed {
    logic [QsymSlotW-1:0] pre_qsym;
    logic [QsymSlotW-1:0] decision_lead;
    logic [QsymSlotW-1:0] chan_lead;
    logic [QsymSlotW-1:0] nco_lead;
    logic [QsymSlotW-1:0] resamp_lead;
    window_geometry_t     geometry_even;  // half_sample 0
    window_geometry_t     geometry_odd;   // half_sample 1
  } sched_config_t;

  // Window opening from the frame model
  typedef struct packed {
    logic              valid;
    logic              due;          // enabled, in the slot mask and allowed to open
    logic [SlotW-1:0]  slot;
    logic [FrameW-1:0] frame;
    logic              half_sample;
    window_geometry_t  geometry;
    logic [RingW-1:0]  ring;
    logic              table_bank;
    logic [TapsW-1:0]  num_taps;
  } open_request_t;

  typedef struct packed {
    logic              valid;
    logic [SlotW-1:0]  slot;
    logic [FrameW-1:0] frame;
  } strobe_event_t;

  // Strobes of one word, one per kind
  typedef struct packed {
    strobe_event_t chan;
    strobe_event_t nco;
    strobe_event_t resamp;
  } strobe_set_t;

  // Fields of a window kept from its opening to its dispatch
  typedef struct packed {
    logic [FrameW-1:0]     frame;
    logic [SlotW-1:0]      slot;
    logic                  half_sample;
    window_geometry_t      geometry;
    logic [TimestampW-1:0] timestamp;
    logic                  table_bank;
    logic [TapsW-1:0]      num_taps;
    logic [RingW-1:0]      ring;
    logic                  settings_changed;
  } window_context_t;

  function automatic logic [RegionIndexW-1:0] region_index(input region_t region);
    logic [RegionIndexW-1:0] base;
    base = region.buffer ? RegionIndexW'(NumCarriers) : '0;
    return base + RegionIndexW'(region.carrier);
  endfunction

endpackage
