// Parameters, message formats and internal records shared by every unit of the slice.
package rb_pkg;

  // BUILD PARAMETERS
`ifdef RB_AGENTS
  localparam int AGENTS = `RB_AGENTS;
`else
  localparam int AGENTS = 32;
`endif
`ifdef RB_TRACKERS
  localparam int TRACKERS = `RB_TRACKERS;
`else
  localparam int TRACKERS = 128;
`endif
`ifdef RB_REQ_ENTRIES
  localparam int REQ_ENTRIES = `RB_REQ_ENTRIES;
`else
  localparam int REQ_ENTRIES = 256;
`endif
`ifdef RB_FILTER_SETS
  localparam int FILTER_SETS = `RB_FILTER_SETS;
`else
  localparam int FILTER_SETS = 2048;
`endif
`ifdef RB_FILTER_WAYS
  localparam int FILTER_WAYS = `RB_FILTER_WAYS;
`else
  localparam int FILTER_WAYS = 16;
`endif
`ifdef RB_FILTER_BANKS
  localparam int FILTER_BANKS = `RB_FILTER_BANKS;
`else
  localparam int FILTER_BANKS = 8;
`endif
`ifdef RB_BI_ENTRIES
  localparam int BI_ENTRIES = `RB_BI_ENTRIES;
`else
  localparam int BI_ENTRIES = 16;
`endif

  localparam int PARTITIONS = 8;
  localparam int IO_PORTS = 4;
  localparam int MEM_READS = (TRACKERS < 112) ? TRACKERS : 112;
  localparam int RESERVED_CREDITS = 4;  // per agent
  localparam int SHARED_POOL = REQ_ENTRIES - RESERVED_CREDITS * AGENTS;
  localparam int LINK_CREDITS = 16;  // receive buffer of every mesh channel
  localparam int HANDOVER_RESERVE = 1;  // free trackers that only a handover may take
  localparam int PARK_LIMIT = 4;  // parked trackers per partition before new issue stops
  localparam int WQ_ROWS = 8;  // filter write queue
  localparam int ATOMIC_SLOTS = 8;
  localparam int COMMIT_WINDOW = 6;  // cycles from an owner or pin read to its commit
  localparam int DRAIN_CYCLES = 6;  // a finished tracker still takes a LINK
  localparam int SNOOP_WAIT_LIMIT = 8;  // cycles a BI or late job waits before a grant is skipped
  localparam int SKIP_TO_COMMIT = 7;  // skip request to the empty F5 commit, A0 to F5

  // ADDRESS MAP
  localparam int PA_W = 48;
  localparam int LINE_BYTES = 64;
  localparam int LINE_BITS = 8 * LINE_BYTES;
  localparam int OFFSET_W = 6;
  localparam int SLICE_W = 4;
  localparam int SLICE_LSB = 12;  // slices interleave on PA[15:12]
  localparam int LINE_W = PA_W - OFFSET_W - SLICE_W;  // slice-local line address
  localparam int SET_W = $clog2(FILTER_SETS);
  localparam int BANK_W = $clog2(FILTER_BANKS);
  localparam int ROW_W = SET_W - BANK_W;
  localparam int ROWS_PER_BANK = FILTER_SETS / FILTER_BANKS;
  localparam int TAG_W = LINE_W - SET_W;
  localparam int WAY_W = $clog2(FILTER_WAYS);

  // IDENTIFIERS
  localparam int AGENT_W = $clog2(AGENTS);
  localparam int TXN_W = 8;
  localparam int HTIDS = TRACKERS + BI_ENTRIES;
  localparam int HTID_W = $clog2(HTIDS);
  localparam int HTID_SPAN = 2 ** HTID_W;  // every value of an HTID
  localparam int TRACKER_W = $clog2(TRACKERS);
  localparam int BI_W = $clog2(BI_ENTRIES);
  localparam int ENTRY_W = $clog2(REQ_ENTRIES);
  localparam int PART_W = $clog2(PARTITIONS);
  localparam int IO_W = $clog2(IO_PORTS);
  localparam int REQUESTERS = AGENTS + IO_PORTS;
  localparam int COUNT_W = 4;  // credit count in grant and return flits
  localparam int STASH_TGT_W = 9;  // stash target field, the same at every build

  // INGRESS WIDTHS
  localparam int CAP_W = $clog2(SHARED_POOL + 1);  // pool count, partition charge and cap
  localparam int REQ_W = $clog2(REQUESTERS);
  localparam int RESERVED_W = $clog2(RESERVED_CREDITS + 1);
  localparam int IO_HELD_W = 2;  // a port holds at most two shared credits
  localparam int TALLY_W = CAP_W + 4;  // credit and entry sums of the checks

  // AXI
  localparam int AXI_ADDR_W = PA_W;
  localparam int AXI_DATA_W = LINE_BITS;
  localparam int AXI_STRB_W = LINE_BYTES;
  localparam int MEM_ID_W = HTID_W;
  localparam int IO_ID_W = 8;
  localparam int IO_USER_W = STASH_TGT_W + 1;  // AWUSER: {TARGET, STASH}

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Hamming check bits plus one overall parity bit
  function automatic int secded_bits(int data_bits);
    int r = 1;
    while ((1 << r) < data_bits + r + 1) r++;
    return r + 1;
  endfunction

  // FILTER ENTRY
  typedef enum logic [1:0] {
    FS_I = 2'd0,  // no holder
    FS_S = 2'd1,  // clean sharers, memory current
    FS_O = 2'd2,  // sharers plus an owner that may be dirty
    FS_U = 2'd3   // one holder in E or M
  } rb_fstate_e;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    rb_fstate_e         state;
    logic [AGENT_W-1:0] owner;    // meaningful in O and U
    logic [AGENTS-1:0]  sharers;  // every holder, owner included
  } rb_fentry_t;

  localparam int FENTRY_W = $bits(rb_fentry_t);
  localparam int FECC_W = secded_bits(FENTRY_W);
  localparam int FCODE_W = FENTRY_W + FECC_W;  // one stored way
  localparam int FROW_W = FILTER_WAYS * FCODE_W;  // one RAM row

  typedef rb_fentry_t [FILTER_WAYS-1:0] rb_frow_t;  // unencoded row

  // FILTER PIPELINE
  // Lines an older decision gave an owner
  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [HTID_W-1:0] line_owner;    // owner of line after the commit
    logic              victim_valid;
    logic [LINE_W-1:0] victim_line;
    logic [HTID_W-1:0] victim_bi;
  } rb_filter_owned_t;

  // Decision of an older request, as later requests see it
  typedef struct packed {
    rb_filter_owned_t owned;
    logic             pin;
    logic [WAY_W-1:0] way;
  } rb_filter_fwd_t;

  typedef struct packed {
    logic              valid;
    logic [HTID_W-1:0] htid;
  } rb_filter_owner_t;

  typedef struct packed {
    logic             valid;
    logic             fatal;
    logic [WAY_W-1:0] way;
  } rb_filter_ecc_t;

  // F4 decides once for each relation to the request one ahead
  localparam int F4_CASES = 3;
  localparam int F4_CASE_NONE = 0;  // the request one ahead used another set
  localparam int F4_CASE_SET = 1;  // it used this set, for another line
  localparam int F4_CASE_LINE = 2;  // it used this line

  function automatic logic [FILTER_WAYS-1:0] way_mask(logic enable, logic [WAY_W-1:0] way);
    return enable ? (FILTER_WAYS'(1) << way) : '0;
  endfunction

  // AGENT CACHE STATES
  typedef enum logic [2:0] {
    ST_I = 3'd0,
    ST_S = 3'd1,
    ST_E = 3'd2,
    ST_O = 3'd3,
    ST_M = 3'd4
  } rb_moesi_e;

  // MESH REQ CHANNEL (agent to home)
  typedef enum logic [3:0] {
    REQ_READ_SHARED             = 4'd0,
    REQ_READ_UNIQUE             = 4'd1,
    REQ_CLEAN_UNIQUE            = 4'd2,
    REQ_WRITE_BACK              = 4'd3,
    REQ_EVICT                   = 4'd4,
    REQ_ATOMIC                  = 4'd5,
    REQ_CREDIT_RETURN           = 4'd6,
    // internal requests of the I/O ports, never on the mesh
    REQ_READ_ONCE               = 4'd8,
    REQ_WRITE_UNIQUE_FULL       = 4'd9,
    REQ_WRITE_UNIQUE_PTL        = 4'd10,
    // stashes; a write stash is its plain write plus 4
    REQ_STASH_ONCE_SHARED       = 4'd11,
    REQ_STASH_ONCE_UNIQUE       = 4'd12,
    REQ_WRITE_UNIQUE_FULL_STASH = 4'd13,
    REQ_WRITE_UNIQUE_PTL_STASH  = 4'd14
  } rb_req_op_e;

  typedef enum logic [2:0] {
    AOP_ADD  = 3'd0,
    AOP_SMIN = 3'd1,
    AOP_SMAX = 3'd2,
    AOP_UMIN = 3'd3,
    AOP_UMAX = 3'd4,
    AOP_SWAP = 3'd5,
    AOP_CAS  = 3'd6
  } rb_atomic_op_e;

  typedef struct packed {
    rb_req_op_e         opcode;
    logic [AGENT_W-1:0] src;
    logic [TXN_W-1:0]   txn_id;
    logic [PA_W-1:0]    addr;
    logic               shared_credit;  // spends a shared credit, else a reserved one
    logic               demand;         // more requests queued at the agent
    rb_atomic_op_e      atomic_op;
    logic [1:0]         atomic_size;    // log2 of bytes
    logic [COUNT_W-1:0] count;          // credits returned by REQ_CREDIT_RETURN
  } rb_req_flit_t;

  // MESH SNP CHANNEL (home to agent)
  typedef enum logic [2:0] {
    SNP_NONE         = 3'd0,
    SNP_SHARED_FWD   = 3'd1,
    SNP_UNIQUE_FWD   = 3'd2,
    SNP_ONCE         = 3'd3,
    SNP_UNIQUE       = 3'd4,
    SNP_UNIQUE_DATA  = 3'd5,
    SNP_STASH_SHARED = 3'd6,  // stash offers
    SNP_STASH_UNIQUE = 3'd7
  } rb_snp_op_e;

  typedef struct packed {
    rb_snp_op_e             opcode;
    logic [AGENT_W-1:0]     tgt;
    logic [HTID_W-1:0]      htid;
    logic [PA_W-1:OFFSET_W] addr;
    logic [AGENT_W-1:0]     fwd_agent;   // requester of a forward
    logic [TXN_W-1:0]       fwd_txn_id;
  } rb_snp_flit_t;

  // MESH RSP CHANNEL (both directions)
  typedef enum logic [2:0] {
    RSP_COMP_ACK     = 3'd0,  // agent to home
    RSP_SNP_RESP     = 3'd1,  // agent to home, no data
    RSP_COMP         = 3'd2,  // home to agent
    RSP_DATA_PULL    = 3'd3,  // home to agent
    RSP_CREDIT_GRANT = 3'd4,  // home to agent
    RSP_STASH_DONE   = 3'd5   // home to agent, grants nothing
  } rb_rsp_op_e;

  typedef struct packed {
    rb_rsp_op_e         opcode;
    logic [AGENT_W-1:0] agent;          // sender inbound, target outbound
    logic [HTID_W-1:0]  htid;
    logic [TXN_W-1:0]   txn_id;
    rb_moesi_e          state;          // grant on Comp, final holder state on SnpResp
    logic               fwd_failed;     // SnpResp to a forward the holder could not serve
    logic               err;
    logic               shared_credit;  // credit type of a grant
    logic [COUNT_W-1:0] count;          // credits granted
  } rb_rsp_flit_t;

  // MESH DAT CHANNEL (both directions; forwards go agent to agent)
  typedef enum logic [1:0] {
    DAT_COMP_DATA     = 2'd0,  // to the requester, from home or a forwarding holder
    DAT_COPY_BACK     = 2'd1,  // pulled write-back data, closes the transaction
    DAT_SNP_RESP_DATA = 2'd2,  // snoop response with data to home
    DAT_ATOMIC_DATA   = 2'd3   // pulled atomic operand
  } rb_dat_op_e;

  typedef struct packed {
    rb_dat_op_e         opcode;
    logic [AGENT_W-1:0] agent;   // sender inbound, target outbound
    logic [HTID_W-1:0]  htid;
    logic [TXN_W-1:0]   txn_id;
    rb_moesi_e          state;   // grant on CompData, holder state otherwise
    logic               dirty;   // data differs from memory
    logic               poison;  // memory read error behind this data
  } rb_dat_hdr_t;

  typedef struct packed {
    rb_dat_hdr_t          hdr;
    logic [LINE_BITS-1:0] data;
  } rb_dat_flit_t;

  // SNOOP JOB (trackers and BI entries to the snoop engine)
  typedef struct packed {
    logic [HTID_W-1:0]  htid;
    rb_snp_op_e         op;          // to every target
    logic [AGENTS-1:0]  targets;
    logic               data_valid;  // data_agent gets SnpUniqueData instead
    logic [AGENT_W-1:0] data_agent;
    logic [LINE_W-1:0]  line;
    logic [AGENT_W-1:0] fwd_agent;   // requester of a forward
    logic [TXN_W-1:0]   fwd_txn_id;
  } rb_snp_job_t;

  // INTERNAL REQUEST RECORD
  typedef struct packed {
    rb_req_op_e          op;
    logic                io;           // requester is an I/O port
    logic [AGENT_W-1:0]  src;          // agent, or I/O port in the low bits
    logic [TXN_W-1:0]    txn_id;       // agent's id, or the port's line-buffer slot
    logic [LINE_W-1:0]   line;
    logic [OFFSET_W-1:0] offset;
    rb_atomic_op_e       atomic_op;
    logic [1:0]          atomic_size;
    logic [AGENT_W-1:0]  stash_tgt;    // target T of a stash
  } rb_req_t;

  // PIPELINE REQUEST (request side to filter)
  typedef enum logic [2:0] {
    PK_NEW     = 3'd0,  // queued head from a partition queue
    PK_REPLAY  = 3'd1,  // pending-list head taking over its owner
    PK_RETRY   = 3'd2,  // parked tracker, replayed by HTID
    PK_DECLINE = 3'd3,  // declined stash, replayed by HTID to take T out of the entry
    PK_SCRUB   = 3'd4   // background scrub of the set in the line's set bits
  } rb_pipe_kind_e;

  typedef struct packed {
    rb_pipe_kind_e      kind;
    logic [ENTRY_W-1:0] entry;      // PK_NEW, PK_REPLAY
    logic [HTID_W-1:0]  htid;       // PK_REPLAY: owner taken over; PK_RETRY: parked tracker
    logic [PART_W-1:0]  partition;
    logic [LINE_W-1:0]  line;
  } rb_pipe_tag_t;

  // DECISION
  typedef enum logic [3:0] {
    TXN_READ        = 4'd0,  // ReadShared
    TXN_READ_UNIQUE = 4'd1,  // ReadUnique, CleanUnique without the requester's bit
    TXN_UPGRADE     = 4'd2,  // CleanUnique
    TXN_COPY_BACK   = 4'd3,  // WriteBack
    TXN_EVICT       = 4'd4,
    TXN_ATOMIC      = 4'd5,
    TXN_IO_READ     = 4'd6,
    TXN_IO_WRITE    = 4'd7,
    TXN_ERROR       = 4'd8,  // completed with an error Comp
    TXN_STASH       = 4'd9   // StashOnceShared, StashOnceUnique
  } rb_txn_e;

  typedef struct packed {
    rb_txn_e            txn;
    rb_snp_op_e         snp_op;            // to every target, SNP_NONE for none
    logic [AGENTS-1:0]  snp_targets;
    logic               snp_data_valid;    // this target gets SnpUniqueData instead
    logic [AGENT_W-1:0] snp_data_agent;
    logic               mem_read;          // read memory at once
    logic               pull;              // send DataPull first
    logic               comp_data;         // answer with CompData, else Comp
    rb_moesi_e          grant;             // S or E; M where dirty data or state O decides
    logic               grant_m_if_dirty;
    logic               req_bit;           // requester's sharer bit at decision
    logic               stash;             // offer the line to T, else the stash was dropped
    logic               stash_fwd;         // StashOnceShared: forward from stash_fwd_agent
    logic [AGENT_W-1:0] stash_fwd_agent;
  } rb_plan_t;

  typedef enum logic [1:0] {
    ACT_START = 2'd0,  // tracker runs the plan
    ACT_LINK  = 2'd1,  // request joins the owner's pending list
    ACT_PARK  = 2'd2   // tracker owns the line and waits
  } rb_action_e;

  typedef enum logic [1:0] {
    PARK_NONE = 2'd0,
    PARK_WAY  = 2'd1,  // every way pinned
    PARK_BI   = 2'd2   // no BI entry or handover tracker
  } rb_park_e;

  // F5 commit, seen by the request side, the trackers and the BI entries
  typedef struct packed {
    rb_pipe_kind_e      kind;
    rb_action_e         action;
    rb_park_e           park;
    logic [HTID_W-1:0]  htid;               // START and PARK: tracker; LINK: owner
    logic [ENTRY_W-1:0] entry;
    logic [PART_W-1:0]  partition;
    rb_req_t            req;
    logic [SET_W-1:0]   set;
    logic [WAY_W-1:0]   way;
    rb_plan_t           plan;
    logic               victim_valid;       // valid way moves into a BI entry
    logic [HTID_W-1:0]  victim_bi;
    logic [LINE_W-1:0]  victim_line;
    rb_fentry_t         victim_entry;
    logic [HTID_W-1:0]  handover_htid;      // tracker reserved for the BI entry
    logic               victim_from_valid;  // victim line is a finished tracker's
    logic [HTID_W-1:0]  victim_from_htid;
  } rb_commit_t;

  // MEMORY PORT REQUESTS
  typedef struct packed {
    logic [HTID_W-1:0] htid;
    logic [LINE_W-1:0] line;
  } rb_mem_rd_t;

  typedef struct packed {
    logic [HTID_W-1:0]     htid;
    logic [LINE_W-1:0]     line;
    logic [LINE_BYTES-1:0] strb;
  } rb_mem_wr_t;

  // I/O DATA COMMAND (trackers to the I/O ports)
  typedef struct packed {
    logic              write;  // copy the write line in, else take the read line out
    logic [IO_W-1:0]   port;
    logic [TXN_W-1:0]  slot;
    logic [HTID_W-1:0] htid;
    logic              err;    // SLVERR on the read line
  } rb_io_cmd_t;

  // ATOMIC UNIT REQUEST (trackers to the operand slots and ALU)
  typedef struct packed {
    logic [HTID_W-1:0]   htid;
    rb_atomic_op_e       op;
    logic [1:0]          size;    // log2 of bytes
    logic [OFFSET_W-1:0] offset;
  } rb_atomic_run_t;

  // APB REGISTER MAP (byte addresses)
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_FIRST = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_INJECT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_CTRL = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_SET = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_PASSES = 12'h024;
  localparam int SCRUB_INTERVAL_W = 16;
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_RESET = 16'd256;
  localparam int SCRUB_PASSES_W = 32;
  localparam logic [APB_ADDR_W-1:0] REG_PART_WEIGHT = 12'h040;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_PART_CAP = 12'h060;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_AGENT_MAP = 12'h080;  // 4 bits per agent, 8 per word
  localparam logic [APB_ADDR_W-1:0] REG_IO_MAP = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_CROSS = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTERS = 12'h100;  // per partition, 4 words each
  localparam logic [APB_ADDR_W-1:0] REG_STASH_PLACED = 12'h180;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_STASH_DECLINED = 12'h1A0;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_STASH_DROPPED = 12'h1C0;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_BW_CTRL = 12'h200;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_BW_READS = 12'h220;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_BW_WRITES = 12'h240;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_BW_THROTTLED = 12'h260;  // 8 words

  // BANDWIDTH REGULATORS
  localparam int BW_RATE_W = 10;  // 1/256 line per cycle
  localparam int BW_BURST_W = 10;  // whole lines
  localparam int BW_LEVEL_W = 19;  // two's complement, 1/256 line
  localparam int BW_COUNT_W = 32;
  localparam logic [BW_RATE_W-1:0] BW_RATE_MAX = 10'd512;
  localparam logic [BW_RATE_W-1:0] BW_RATE_RESET = 10'd512;
  localparam logic [BW_BURST_W-1:0] BW_BURST_MIN = 10'd32;
  localparam logic [BW_BURST_W-1:0] BW_BURST_RESET = 10'd32;
  localparam logic signed [BW_LEVEL_W-1:0] BW_FLOOR = -19'sd8192;  // -32 lines

  typedef struct packed {
    logic [BW_BURST_W-1:0] burst;   // as written
    logic [BW_RATE_W-1:0]  rate;    // as written
    logic                  enable;
  } rb_bw_ctrl_t;

  // ERROR CODES (error log)
  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_ECC_CORRECTED = 4'd1,
    ERR_ECC_FATAL     = 4'd2,
    ERR_MEM_READ      = 4'd3,
    ERR_MEM_WRITE     = 4'd4,
    ERR_CREDIT        = 4'd5,   // request without a credit
    ERR_LINK_CREDIT   = 4'd6,   // credit beyond the link's count
    ERR_UNEXPECTED    = 4'd7,   // bad HTID or a message no tracker waits for
    ERR_WRONG_SLICE   = 4'd8,
    ERR_BAD_ATOMIC    = 4'd9,
    ERR_IO            = 4'd10,
    ERR_BAD_STASH     = 4'd11
  } rb_err_e;

  typedef struct packed {
    rb_err_e     code;
    logic [27:0] info;  // set and way, HTID, agent or port, by code
  } rb_err_t;

  // ADDRESS HELPERS
  function automatic logic [SLICE_W-1:0] slice_of(logic [PA_W-1:0] pa);
    return pa[SLICE_LSB+:SLICE_W];
  endfunction

  function automatic logic [LINE_W-1:0] line_of(logic [PA_W-1:0] pa);
    return {pa[PA_W-1:SLICE_LSB+SLICE_W], pa[SLICE_LSB-1:OFFSET_W]};
  endfunction

  function automatic logic [PA_W-1:0] pa_of(logic [LINE_W-1:0] line, logic [SLICE_W-1:0] slice);
    return {
      line[LINE_W-1:SLICE_LSB-OFFSET_W], slice, line[SLICE_LSB-OFFSET_W-1:0], {OFFSET_W{1'b0}}
    };
  endfunction

  function automatic logic [SET_W-1:0] set_of(logic [LINE_W-1:0] line);
    return line[SET_W-1:0];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(logic [LINE_W-1:0] line);
    return line[LINE_W-1:SET_W];
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(logic [SET_W-1:0] set);
    return set[BANK_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [SET_W-1:0] set);
    return set[SET_W-1:BANK_W];
  endfunction

  function automatic logic is_tracker(logic [HTID_W-1:0] htid);
    return htid < HTID_W'(TRACKERS);
  endfunction

  // STASH HELPERS
  // The stash fields sit in bits that their messages leave unused: the target over
  // atomic_op, atomic_size and count of REQ, the accept bit over shared_credit of RSP.
  function automatic logic [STASH_TGT_W-1:0] req_stash_tgt(rb_req_flit_t flit);
    return {flit.atomic_op, flit.atomic_size, flit.count};
  endfunction

  function automatic logic rsp_stash_accept(rb_rsp_flit_t flit);
    return flit.shared_credit;
  endfunction

  function automatic logic is_stash_once(rb_req_op_e op);
    return op inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE};
  endfunction

  function automatic logic is_write_stash(rb_req_op_e op);
    return op inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH};
  endfunction

  function automatic logic is_stash(rb_req_op_e op);
    return is_stash_once(op) || is_write_stash(op);
  endfunction

  // Compared at 32 bits, because HTIDS does not fit in an HTID when it is a
  // power of two.
  function automatic logic is_htid(logic [HTID_W-1:0] htid);
    return 32'(htid) < HTIDS;
  endfunction

  // PREFIX MASKS
  // A caller zero-extends its vector to PREFIX_W bits, gives its own width
  // and truncates the result. The steps stop at that width, so synthesis
  // keeps the log-depth tree of the caller's width and drops the constant
  // upper part. The tracker map and the requester vector are the widest
  // callers.
  localparam int PREFIX_W = (TRACKERS > REQUESTERS) ? TRACKERS : REQUESTERS;

  // bits strictly above each set bit
  function automatic logic [PREFIX_W-1:0] bits_above(logic [PREFIX_W-1:0] bits, int width);
    logic [PREFIX_W-1:0] prefix;
    prefix = bits << 1;
    for (int shift = 1; shift < width; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  function automatic logic [PREFIX_W-1:0] lowest_one(logic [PREFIX_W-1:0] bits, int width);
    return bits & ~bits_above(bits, width);
  endfunction

endpackage
