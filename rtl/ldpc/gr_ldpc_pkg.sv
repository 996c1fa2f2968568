// Shared configuration, types and constants of the QC-LDPC decoder.
package gr_ldpc_pkg;

  // RELEASE

  localparam logic [15:0] IdTag = 16'h474C;  // "GL"
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  // BUILD CONFIGURATION

  typedef struct packed {
    int unsigned lanes;         // largest Z, 1 .. 96
    int unsigned columns;       // largest nb
    int unsigned layers;        // largest mb
    int unsigned degree_max;    // blocks a layer
    int unsigned entries;       // blocks a code
    int unsigned code_slots;
    int unsigned ctx_depth;     // context queue
    int unsigned status_depth;  // status FIFO
    int unsigned qfifo_depth;   // entries between read and write phase
    int unsigned layer_states;  // finished layers waiting for their write phase
  } gr_ldpc_cfg_t;

  localparam gr_ldpc_cfg_t GR_LDPC_CFG = '{
      lanes: 96,
      columns: 32,
      layers: 16,
      degree_max: 24,
      entries: 128,
      code_slots: 8,
      ctx_depth: 16,
      status_depth: 16,
      qfifo_depth: 64,
      layer_states: 4
  };

  // Small build of the unit testbenches
  localparam gr_ldpc_cfg_t GR_LDPC_CFG_SMALL = '{
      lanes: 8,
      columns: 32,
      layers: 16,
      degree_max: 24,
      entries: 128,
      code_slots: 8,
      ctx_depth: 16,
      status_depth: 16,
      qfifo_depth: 64,
      layer_states: 4
  };

  // NAMED WIDTHS

  localparam int unsigned MaxLanes = 96;
  localparam int unsigned MaxColumns = 32;
  localparam int unsigned MaxLayers = 16;
  localparam int unsigned MaxEntries = 128;
  localparam int unsigned MinDegree = 2;
  localparam int unsigned MaxDegree = 24;
  localparam int unsigned MaxPunctured = 3;
  localparam int unsigned MaxIterations = 32;
  localparam int unsigned CodeSlots = 8;

  localparam int unsigned ZWidth = 7;  // Z and shifts, 0 .. 96
  localparam int unsigned ColWidth = 5;  // block column 0 .. 31
  localparam int unsigned NbWidth = 6;  // nb 2 .. 32
  localparam int unsigned MbWidth = 5;  // mb 1 .. 16
  localparam int unsigned LayerWidth = 4;  // layer index 0 .. 15
  localparam int unsigned PunctWidth = 2;
  localparam int unsigned EntryWidth = 7;  // entry index 0 .. 127
  localparam int unsigned EntryCountWidth = 8;  // 0 .. 128
  localparam int unsigned DegreeWidth = 5;  // position in a layer 0 .. 23
  localparam int unsigned CodeSlotWidth = 3;
  localparam int unsigned RuleWidth = 4;
  localparam int unsigned UseCountWidth = 6;

  localparam int unsigned LlrWidth = 8;  // soft input
  localparam int unsigned AppWidth = 10;  // a-posteriori values and Q
  localparam int unsigned MsgWidth = 7;  // check-to-variable messages
  localparam int unsigned MagWidth = MsgWidth - 1;
  localparam int unsigned ScaleWidth = 5;  // sixteenths, 1 .. 16
  localparam int unsigned OffsetWidth = 4;
  localparam int unsigned IterWidth = 6;  // 0 .. 32

  localparam int unsigned TagWidth = 8;
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned FrameSlots = 2;
  localparam int unsigned InSlots = 2;
  localparam int unsigned HdBuffers = 3;
  localparam int unsigned HdBufWidth = 2;

  localparam int unsigned AxisDataWidth = 64;
  localparam int unsigned AxisLanes = AxisDataWidth / LlrWidth;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Read latency of every core memory and of the input slots, address to data
  localparam int unsigned MemRdLatency = 1;
  localparam int unsigned QsnStages = 2;

  localparam int signed AppMax = 2 ** (AppWidth - 1) - 1;
  localparam int signed MagMax = 2 ** MagWidth - 1;

  typedef logic [ZWidth-1:0] z_t;
  typedef logic [ColWidth-1:0] col_t;
  typedef logic [EntryWidth-1:0] entry_idx_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [CodeSlotWidth-1:0] code_slot_t;
  typedef logic [IterWidth-1:0] iter_t;
  typedef logic [HdBufWidth-1:0] hd_buf_t;
  typedef logic signed [LlrWidth-1:0] llr_t;
  typedef logic signed [AppWidth-1:0] app_t;
  typedef logic signed [MsgWidth-1:0] msg_t;

  // CODE TABLE

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_VALID   = 2'd1,
    SLOT_INVALID = 2'd2
  } slot_state_e;

  // Rule numbers of a refused code, first rule broken
  typedef enum logic [RuleWidth-1:0] {
    RULE_NONE        = 4'd0,
    RULE_DESCRIPTOR  = 4'd1,
    RULE_COLUMN      = 4'd2,
    RULE_SHIFT       = 4'd3,
    RULE_DEGREE_HIGH = 4'd4,
    RULE_REPEAT      = 4'd5,
    RULE_ENTRIES     = 4'd6,
    RULE_DEGREE_LOW  = 4'd7,
    RULE_OPEN        = 4'd8,
    RULE_LAYERS      = 4'd9,
    RULE_UNUSED      = 4'd10
  } rule_e;

  typedef struct packed {
    z_t                        z;
    logic [NbWidth-1:0]        nb;
    logic [MbWidth-1:0]        mb;
    logic [PunctWidth-1:0]     p;
  } desc_t;

  // What setup and the scheduler see of a slot
  typedef struct packed {
    slot_state_e                state;
    desc_t                      desc;
    logic [EntryCountWidth-1:0] entries;
  } slot_info_t;

  // One nonzero block as stored in the entry RAM
  typedef struct packed {
    col_t column;
    z_t   shift;
    logic last;  // closes its layer
  } entry_t;

  // Code-table access forwarded by the registers in the APB access phase
  typedef enum logic [2:0] {
    CODE_REG_SEL    = 3'd0,
    CODE_REG_DESC   = 3'd1,
    CODE_REG_ENTRY  = 3'd2,
    CODE_REG_COMMIT = 3'd3,
    CODE_REG_STATE  = 3'd4,
    CODE_REG_SLOTS  = 3'd5
  } code_reg_e;

  typedef struct packed {
    logic                    write;
    code_reg_e               index;
    logic [ApbDataWidth-1:0] wdata;
  } code_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] rdata;
    logic                    error;
  } code_rsp_t;

  // JOBS

  typedef struct packed {
    tag_t                   tag;
    code_slot_t             code;
    iter_t                  iterations;  // limit, 1 .. 32 legal
    logic                   early_stop;
    logic [ScaleWidth-1:0]  scale;
    logic [OffsetWidth-1:0] offset;
  } ctx_t;

  typedef struct packed {
    logic config_error;
    logic input_short;
    logic input_long;
    logic aborted;
    logic input_missing;
  } job_flags_t;

  // Loaded job handed from the front end to the core
  typedef struct packed {
    ctx_t                       ctx;
    seq_t                       seq;
    desc_t                      desc;
    logic [EntryCountWidth-1:0] entries;
    logic                       in_slot;
  } job_t;

  // Every job, in push order, from the front end to the output stage
  typedef struct packed {
    tag_t                  tag;
    seq_t                  seq;
    code_slot_t            code;
    job_flags_t            flags;
    logic                  decoded;  // went to the core, its bits wait in a decision buffer
    z_t                    z;
    logic [NbWidth-1:0]    kb;
  } rec_t;

  // Frame finished by the core
  typedef struct packed {
    hd_buf_t hd_buf;
    iter_t   iterations;
    logic    parity_ok;
    logic    early_stop;
    logic    aborted;
  } done_t;

  // CORE PIPELINE

  // Tag of one entry on its way from issue to write-back
  typedef struct packed {
    logic                   frame;
    col_t                   column;
    z_t                     shift;
    z_t                     z;
    entry_idx_t             entry;       // message memory address within the frame slot
    logic [DegreeWidth-1:0] position;    // place within its layer
    logic                   first;       // opens its layer
    logic                   last;        // closes its layer
    logic                   info;        // information column, writes hard decisions
    logic                   counts;      // feeds the stop test and PARITY_OK
    hd_buf_t                hd_buf;
    logic [ScaleWidth-1:0]  scale;
    logic [OffsetWidth-1:0] offset;
    iter_t                  iteration;   // observation only
    logic [LayerWidth-1:0]  layer;       // observation only
  } etag_t;

  // STATUS WORD

  typedef struct packed {
    logic [2:0] reserved;
    logic       input_missing;
    logic       aborted;
    logic       input_long;
    logic       input_short;
    logic       config_error;
    logic       early_stop;
    logic       parity_ok;
    iter_t      iterations;
    seq_t       seq;
    tag_t       tag;
  } status_t;

endpackage
