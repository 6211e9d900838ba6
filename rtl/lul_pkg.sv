// ============================================================================
// lul_pkg.sv : shared types, formats and build configurations
// ============================================================================

package lul_pkg;

  // ==========================================================================
  // Build configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned copies;         // datapath copies: 2 barrel, 1 end-cap
    int unsigned layers;         // straw layers and elastic FIFOs
    int unsigned roads;          // road-table entries
    int unsigned queue_depth;    // candidate pool entries
    int unsigned elastic_depth;  // entries per elastic FIFO
    int unsigned output_depth;   // decision-word queue entries
    int unsigned refresh_ticks;  // scrub ticks between TMR refresh strobes
  } lul_cfg_t;

  localparam lul_cfg_t LulCfgBarrel = '{
    copies:         2,
    layers:         32,
    roads:          64,
    queue_depth:    16,
    elastic_depth:  8,
    output_depth:   4,
    refresh_ticks:  256
  };

  localparam lul_cfg_t LulCfgEndcap = '{
    copies:         1,
    layers:         32,
    roads:          64,
    queue_depth:    16,
    elastic_depth:  8,
    output_depth:   4,
    refresh_ticks:  256
  };

  // ==========================================================================
  // Fixed widths
  // ==========================================================================

  localparam int unsigned Layers        = 32;
  localparam int unsigned LayerWidth    = 5;
  localparam int unsigned Roads         = 64;
  localparam int unsigned RoadWidth     = 6;
  localparam int unsigned QueueDepth    = 16;
  localparam int unsigned EntryWidth    = 4;
  localparam int unsigned Slots         = 2;
  localparam int unsigned MaxCopies     = 2;

  localparam int unsigned CrossingWidth = 12;
  localparam int unsigned StrawWidth    = 8;
  localparam int unsigned DriftWidth    = 5;
  localparam int unsigned TotWidth      = 6;
  localparam int unsigned CountWidth    = 6;
  localparam int unsigned DefaultOrbit  = 3564;

  // engine geometry
  localparam int unsigned Units         = 8;
  localparam int unsigned UnitWidth     = 3;
  localparam int unsigned Gates         = 4;
  localparam int unsigned InputsX       = 4;
  localparam int unsigned Inputs        = InputsX + Units;   // 12 lane inputs
  localparam int unsigned Lanes         = Gates * Inputs;    // 48
  localparam int unsigned Steps         = Layers;

  // number formats
  localparam int unsigned ActWidth      = 10;  // x and h, 9 fraction bits
  localparam int unsigned ActFrac       = 9;
  localparam int unsigned WeightWidth   = 8;   // weights and biases, 5 fraction bits
  localparam int unsigned WeightFrac    = 5;
  localparam int unsigned ProductWidth  = ActWidth + WeightWidth;  // 18, 14 fraction bits
  localparam int unsigned SumWidth      = 24;  // gate sum, 14 fraction bits
  localparam int unsigned SumFrac       = 14;
  localparam int unsigned SigWidth      = 17;  // i, f, o unsigned, 16 fraction bits
  localparam int unsigned SigFrac       = 16;
  localparam int unsigned TanhWidth     = 16;  // g signed, 14 fraction bits
  localparam int unsigned TanhFrac      = 14;
  localparam int unsigned CellWidth     = 12;  // c signed, 10 fraction bits
  localparam int unsigned CellFrac      = 10;
  localparam int unsigned ScoreWidth    = 8;

  // parameter store
  localparam int unsigned ParamRows     = 9;   // 8 unit rows and the head row
  localparam int unsigned RowWidth      = 4;
  localparam int unsigned HeadRow       = 8;
  localparam int unsigned RowWords      = 7;
  localparam int unsigned HeadWords     = 2;
  localparam int unsigned BankWords     = 58;  // 8 x 7 + 2
  localparam int unsigned WordAddrWidth = 6;
  localparam int unsigned DataBits      = 64;
  localparam int unsigned CodeBits      = 72;
  localparam int unsigned ParamBytes    = 464; // BankWords x 8
  localparam int unsigned ParamAddrWidth = 9;
  localparam int unsigned RowDataBits   = RowWords * DataBits;  // 448

  localparam int unsigned HitCodeBits   = 39;  // SECDED (39,32)

  // Hsiao check-bit rows, printed by rtl/prim/lul_secded_gen.py
  localparam logic [7:0][63:0] SecdedRows64 = {
    64'hdaa29295152494a4,
    64'hd6950b22a292a494,
    64'hb654644c54945292,
    64'hb52954928a499252,
    64'had4a8a315252494a,
    64'h6d923146292a4a49,
    64'h6b25494945492529,
    64'h5b48a4a8a8a52925
  };

  localparam logic [6:0][31:0] SecdedRows32 = {
    32'h3254ca54,
    32'h49932952,
    32'ha62ca54a,
    32'h995294aa,
    32'h64ca5329,
    32'h53294ca5,
    32'h8ca53295
  };

  // ==========================================================================
  // Port and record formats
  // ==========================================================================

  typedef logic [CrossingWidth-1:0] crossing_t;

  // hit at a layer input, 32 bits
  typedef struct packed {
    logic [CrossingWidth-1:0] crossing;  // [31:20]
    logic [StrawWidth-1:0]    straw;     // [19:12]
    logic [DriftWidth-1:0]    drift;     // [11:7]
    logic [TotWidth-1:0]      tot;       // [6:1]
    logic                     ht;        // [0]
  } lul_hit_t;

  // decision flags
  typedef struct packed {
    logic config_error;   // [5]
    logic loss;           // [4]
    logic input_error;    // [3]
    logic param_error;    // [2]
    logic uncorrectable;  // [1]
    logic corrected;      // [0]
  } lul_flags_t;

  // decision word, 41 bits, even parity over all bits
  typedef struct packed {
    logic                     parity;     // [40]
    logic                     bank;       // [39]
    lul_flags_t               flags;      // [38:33]
    logic                     decision;   // [32]
    logic [ScoreWidth-1:0]    score;      // [31:24]
    logic [CountWidth-1:0]    hit_count;  // [23:18]
    logic [RoadWidth-1:0]     road;       // [17:12]
    logic [CrossingWidth-1:0] crossing;   // [11:0]
  } lul_decision_t;

  // hit in an event buffer, crossing dropped, even parity
  typedef struct packed {
    logic                  parity;  // [20]
    logic [StrawWidth-1:0] straw;   // [19:12]
    logic [DriftWidth-1:0] drift;   // [11:7]
    logic [TotWidth-1:0]   tot;     // [6:1]
    logic                  ht;      // [0]
  } lul_event_hit_t;

  // one closed crossing from ingest to the road builder
  typedef struct packed {
    logic [CrossingWidth-1:0]   crossing;
    logic [Layers-1:0]          mask;
    lul_event_hit_t [Layers-1:0] hits;
  } lul_event_t;

  // road-table entry, even parity over the other 21 bits
  typedef struct packed {
    logic                  parity;      // [21]
    logic                  enable;      // [20]
    logic [3:0]            half_width;  // [19:16] straws
    logic signed [7:0]     slope;       // [15:8]  1/16 straw per layer
    logic [StrawWidth-1:0] base;        // [7:0]   straw at layer 0
  } lul_road_t;

  // candidate record, one per layer, even parity
  typedef struct packed {
    logic                  parity;  // [12]
    logic                  ht;      // [11]
    logic [TotWidth-1:0]   tot;     // [10:5]
    logic [DriftWidth-1:0] drift;   // [4:0]
  } lul_record_t;

  localparam int unsigned RecordWidth   = $bits(lul_record_t);   // 13
  localparam int unsigned RecordsPerWord = 4;
  localparam int unsigned RecordWords   = Layers / RecordsPerWord; // 8

  typedef lul_record_t [RecordsPerWord-1:0] lul_record_word_t;  // 52 bits

  // candidate header, even parity over the other bits
  typedef struct packed {
    logic                     parity;
    logic                     config_error;  // raised at the start of the scan
    logic [CountWidth-1:0]    hit_count;
    logic [Layers-1:0]        mask;
    logic [RoadWidth-1:0]     road;
    logic [CrossingWidth-1:0] crossing;
  } lul_header_t;

  // ==========================================================================
  // Requests and responses between units
  // ==========================================================================

  // road builder to candidate queue, one record word a cycle
  typedef struct packed {
    logic                          valid;
    logic                          first;   // word 0, allocates an entry
    logic                          last;    // word 7, header valid
    logic [$clog2(RecordWords)-1:0] word;
    lul_record_word_t              records;
    lul_header_t                   header;
  } lul_cand_write_t;

  // waiting-list head offered to the sequencer
  typedef struct packed {
    logic                  valid;
    logic [EntryWidth-1:0] entry;
    lul_header_t           header;
  } lul_cand_head_t;

  // record read from the candidate queue, data one cycle later
  typedef struct packed {
    logic                           valid;
    logic [EntryWidth-1:0]          entry;
    logic [$clog2(RecordWords)-1:0] word;
  } lul_record_read_t;

  // entry release at retire
  typedef struct packed {
    logic                  valid;
    logic [EntryWidth-1:0] entry;
  } lul_release_t;

  // source of the lane activations h at the first cycle of a step
  typedef enum logic [1:0] {
    HSrcCommitted = 2'd0,  // voted committed state of the slot
    HSrcLatest    = 2'd1   // own copy's newest results, unit 7 forwarded
  } lul_hsrc_e;

  // tag carried by every issue cycle down each copy's pipeline
  typedef struct packed {
    logic                 slot;
    logic [1:0]           gen;         // slot generation, stale results are dropped
    logic [UnitWidth-1:0] unit;
    logic                 head;        // head cycle, unit is 0
    logic                 step_first;  // first issue cycle of a step or head, loads activations
    logic [1:0]           pass;        // 0 first, 1 second (end-cap), 2 third pass
    logic [1:0]           rotation;
    logic                 bank;
    lul_hsrc_e            h_src;
  } lul_tag_t;

  typedef struct packed {
    logic     valid;
    lul_tag_t tag;
  } lul_issue_t;

  // lane inputs x0..x3 of the slot being issued
  typedef logic [InputsX-1:0][ActWidth-1:0] lul_x_vec_t;
  typedef logic [Units-1:0][ActWidth-1:0]   lul_h_vec_t;
  typedef logic [Units-1:0][CellWidth-1:0]  lul_c_vec_t;

  // weight row fetch, one per copy
  typedef struct packed {
    logic                valid;
    logic                bank;
    logic [RowWidth-1:0] row;
  } lul_fetch_req_t;

  typedef struct packed {
    logic [RowDataBits-1:0] data;       // decoded, word w in [64w+63:64w]
    logic                   corrected;  // a single-bit error was corrected
    logic                   error;      // a double-bit error in a word of the row
  } lul_fetch_rsp_t;

  // gates of one issue cycle after the hardsigmoid and hardtanh clips
  typedef struct packed {
    logic                                valid;
    lul_tag_t                            tag;
    logic                                param_error;
    logic [Gates-1:0][SigWidth-1:0]      gate;          // i, f, o unsigned, g signed 14 fraction bits
    logic [SigWidth/2:0][2:0]            input_digits;  // i as radix-4 digits {negative, one, two}
  } lul_sums_t;

  // hidden-output stage of one copy
  typedef struct packed {
    logic                  valid;
    lul_tag_t              tag;
    logic                  param_error;
    logic [ActWidth-1:0]   h;
    logic [CellWidth-1:0]  c;
    logic [ScoreWidth-1:0] score;  // head cycle only
  } lul_result_t;

  // fault-manager verdict at a commit
  typedef struct packed {
    logic                  valid;
    logic                  slot;
    logic                  head;
    logic                  mismatch;     // results differ and were not voted
    logic                  corrected;    // a vote corrected the step
    logic                  param_error;  // a double-bit weight error in the step
    logic [ScoreWidth-1:0] score;
    logic                  decision;
  } lul_verdict_t;

  // finished road from the sequencer to the output stage
  typedef struct packed {
    logic                     valid;
    logic                     bank;
    logic                     corrected;
    logic                     uncorrectable;
    logic                     param_error;
    logic                     input_error;
    logic                     config_error;  // carried from the candidate header
    logic                     decision;
    logic [ScoreWidth-1:0]    score;
    logic [CountWidth-1:0]    hit_count;
    logic [RoadWidth-1:0]     road;
    logic [CrossingWidth-1:0] crossing;
  } lul_retire_t;

  // ==========================================================================
  // Slow control
  // ==========================================================================

  // byte access from the I2C target to the register file
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [15:0] addr;
    logic [7:0]  wdata;
  } lul_reg_req_t;

  typedef struct packed {
    logic       valid;
    logic       error;  // refused, the target answers NACK
    logic [7:0] rdata;
  } lul_reg_rsp_t;

  // byte access to the shadow parameter bank
  typedef struct packed {
    logic                      valid;
    logic                      write;
    logic [ParamAddrWidth-1:0] addr;
    logic [7:0]                wdata;
  } lul_param_req_t;

  typedef struct packed {
    logic       valid;
    logic       refused;
    logic [7:0] rdata;
  } lul_param_rsp_t;

  // road-table write, held until accepted at an event boundary
  typedef struct packed {
    logic                 valid;
    logic [RoadWidth-1:0] index;
    lul_road_t            entry;
  } lul_road_write_t;

  // committed configuration
  typedef struct packed {
    logic                     enable;
    logic [7:0]               threshold;
    logic [CountWidth-1:0]    min_hits;
    logic [CountWidth-1:0]    min_ht;
    logic [2:0]               window;        // 1 to 7
    logic [CrossingWidth-1:0] orbit_length;  // crossings per orbit
    logic [15:0]              crc_expected;
    logic [7:0]               alarm_mask;
    logic [7:0]               scrub_interval;
  } lul_config_t;

  // ingest events for counters, one bit per layer
  typedef struct packed {
    logic [Layers-1:0] late;       // outside the closed pointer and the counter
    logic [Layers-1:0] order;      // not after the newest FIFO entry
    logic [Layers-1:0] overflow;   // FIFO full
    logic [Layers-1:0] discard;    // head popped and discarded at a close
    logic [Layers-1:0] flush;      // flushed by an out-of-phase bunch reset
    logic [Layers-1:0] ecc_error;  // uncorrectable FIFO entry
    logic [Layers-1:0] corrected;  // corrected FIFO entry
    logic              lapped;     // crossing closed without an event
  } lul_ingest_events_t;

  // status pulses and levels gathered for the register file
  typedef struct packed {
    lul_ingest_events_t ingest;
    logic               event_parity;     // event discarded for a record parity error
    logic               road_parity;      // road-table entry with a parity error read
    logic               road_error;       // a road-table entry fails its parity, level
    logic               cand_accepted;    // candidate written into the pool
    logic               cand_overflow;    // candidate dropped, pool full
    logic               road_done;        // road retired with a score
    logic               road_aborted;     // road retired without a score
    logic               mismatch;         // step or head results differed at the first compare
    logic               corrected_first;  // vote outvoted the first input (A1 or P1)
    logic               corrected_second; // vote outvoted the second input (B1 or P2)
    logic               double_fault;     // third pass could not be voted
    logic               uncorrectable;    // road retired with the uncorrectable flag
    logic               param_double;     // double-bit weight error on a fetch
    logic               param_single;     // corrected weight error on a fetch
    logic               scrub_corrected;  // scrubber wrote back a corrected word
    logic               scrub_double;     // scrubber found a double-bit error
    logic               input_error;      // header or record parity error in the sequencer
    logic               decision_sent;    // word taken at the output port
    logic               reload_done;      // CRC matched, banks swapped
    logic               reload_failed;    // CRC differed
    logic               write_refused;    // host write to the shadow bank refused
    logic               bank_active;      // bank taken by new roads
    logic               bank_valid;       // the active bank has passed a reload
    logic               checking;         // CRC check in progress
    logic               shadow_held;      // a slot still holds the shadow bank
  } lul_status_t;

endpackage
