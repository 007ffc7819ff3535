// Shared definitions of the Thisted-L2C agent
package tst_pkg;

  // Fixed by the ring format
  localparam int unsigned LineAddrBits = 34;
  localparam int unsigned StopBits = 4;
  localparam int unsigned TokenBits = 5;
  localparam int unsigned TokensPerLine = 16;
  localparam int unsigned LineBits = 512;
  localparam int unsigned BeatBits = 256;
  localparam int unsigned BeatsPerLine = LineBits / BeatBits;
  localparam int unsigned CoreIdBits = 6;
  localparam int unsigned MaxRings = 2;
  localparam int unsigned MemStops = 2;

  typedef logic [LineAddrBits-1:0] line_addr_t;
  typedef logic [StopBits-1:0] stop_id_t;
  typedef logic [TokenBits-1:0] token_count_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [BeatBits-1:0] beat_data_t;
  typedef logic [CoreIdBits-1:0] core_id_t;

  // Build configuration
  typedef struct packed {
    int unsigned                       NUM_STOPS;
    logic [MemStops-1:0][StopBits-1:0] MEM_STOP_ID;
    int unsigned                       RING_COUNT;
    bit                                EXCLUSIVE_GRANT;
    int unsigned                       SETS;
    int unsigned                       WAYS;
    int unsigned                       MSHRS;
    int unsigned                       MERGES;
    int unsigned                       VICTIMS;
    int unsigned                       RETURN_ENTRIES;
    int unsigned                       RSP_QUEUE_DEPTH;
  } tst_cfg_t;

  // Full-size agent on the 16-stop ring, memory stops at 7 and 15
  localparam tst_cfg_t TstCfgDefault = '{
      NUM_STOPS: 16,
      MEM_STOP_ID: {4'd15, 4'd7},
      RING_COUNT: 2,
      EXCLUSIVE_GRANT: 1'b1,
      SETS: 512,
      WAYS: 8,
      MSHRS: 16,
      MERGES: 4,
      VICTIMS: 8,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: 312
  };

  // Small agent for random tests: 16 sets force evictions, 4 agents and 2 memory stops
  localparam tst_cfg_t TstCfgSmall = '{
      NUM_STOPS: 6,
      MEM_STOP_ID: {4'd5, 4'd2},
      RING_COUNT: 2,
      EXCLUSIVE_GRANT: 1'b1,
      SETS: 16,
      WAYS: 8,
      MSHRS: 16,
      MERGES: 4,
      VICTIMS: 8,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: 72
  };

  // Derived sizes
  function automatic int unsigned cfg_agents(tst_cfg_t cfg);
    return cfg.NUM_STOPS - MemStops;
  endfunction

  function automatic int unsigned cfg_set_bits(tst_cfg_t cfg);
    return $clog2(cfg.SETS);
  endfunction

  function automatic int unsigned cfg_tag_bits(tst_cfg_t cfg);
    return LineAddrBits - $clog2(cfg.SETS);
  endfunction

  // Ring selection and home memory stop (PA[6] and PA[7] are line address bits 0 and 1)
  function automatic logic line_ring(tst_cfg_t cfg, line_addr_t addr);
    return (cfg.RING_COUNT == 2) ? addr[0] : 1'b0;
  endfunction

  function automatic stop_id_t line_home(tst_cfg_t cfg, line_addr_t addr);
    return cfg.MEM_STOP_ID[addr[1]];
  endfunction

  // Hops from one stop to another along ring 0 (ring 1 runs the other way)
  function automatic stop_id_t ring_distance(logic ring, stop_id_t from, stop_id_t to);
    return ring ? stop_id_t'(from - to) : stop_id_t'(to - from);
  endfunction

  // Ring messages; valid, want and mark belong to the slot
  typedef enum logic [1:0] {
    REQ_GETS    = 2'd0,
    REQ_GETM    = 2'd1,
    REQ_COLLECT = 2'd2
  } ring_req_kind_e;

  typedef struct packed {
    logic           valid;
    logic           want;
    logic           mark;
    line_addr_t     addr;
    ring_req_kind_e kind;
    stop_id_t       source;
  } ring_req_t;

  typedef struct packed {
    logic         valid;
    logic         want;
    logic         mark;
    line_addr_t   addr;
    token_count_t tokens;
    logic         prio;
    logic         store_pending;
    stop_id_t     fdest;
    stop_id_t     dest;
  } ring_tok_t;

  typedef struct packed {
    logic         valid;
    logic         want;
    logic         mark;
    line_addr_t   addr;
    token_count_t tokens;
    logic         prio;
    logic         dirty;
    logic         store_pending;
    stop_id_t     fdest;
    stop_id_t     dest;
    line_data_t   data;
  } ring_data_t;

  // L1 miss interface
  typedef enum logic [1:0] {
    CORE_READ_SHARED = 2'd0,
    CORE_READ_UNIQUE = 2'd1,
    CORE_UPGRADE     = 2'd2
  } core_req_kind_e;

  typedef enum logic {
    GRANT_SHARED = 1'b0,
    GRANT_UNIQUE = 1'b1
  } grant_e;

  typedef enum logic {
    PROBE_INVALIDATE = 1'b0,
    PROBE_DOWNGRADE  = 1'b1
  } probe_kind_e;

  typedef struct packed {
    core_id_t       id;
    core_req_kind_e kind;
    line_addr_t     addr;
  } core_req_t;

  // Writeback beat; both beats carry the line address, beat 1 has last set
  typedef struct packed {
    line_addr_t addr;
    logic       last;
    beat_data_t data;
  } core_wb_t;

  // Response beat; a dataless grant is one beat with has_data clear and last set
  typedef struct packed {
    core_id_t   id;
    grant_e     grant;
    logic       has_data;
    logic       last;
    beat_data_t data;
  } core_rsp_t;

  typedef struct packed {
    line_addr_t  addr;
    probe_kind_e kind;
  } probe_t;

  // Probe answer; dirty answers take two beats, the others one with last set
  typedef struct packed {
    logic       had_copy;
    logic       dirty;
    logic       last;
    beat_data_t data;
  } probe_rsp_t;

  // Register block
  localparam int unsigned ApbAddrBits = 12;
  localparam int unsigned ApbDataBits = 32;
  localparam logic [31:0] BlockId = 32'h7432_4c01;

  typedef enum logic [3:0] {
    ERR_TOKEN_COUNT        = 4'd0,
    ERR_PRIO_ON_TOKEN_RING = 4'd1,
    ERR_PRIO_RETURN        = 4'd2,
    ERR_MERGE_OVERFLOW     = 4'd3,
    ERR_UNEXPECTED_MESSAGE = 4'd4,
    ERR_L1_PROTOCOL        = 4'd5
  } error_kind_e;

  localparam int unsigned ErrorKinds = 6;

  // ---------------------------------------------------------------------------
  // Channels between the units. Index widths are sized for the largest build;
  // smaller builds leave the upper bits zero.
  // ---------------------------------------------------------------------------
  localparam int unsigned SetIdxBits = 9;
  localparam int unsigned WayBits = 3;
  localparam int unsigned MshrIdxBits = 4;
  localparam int unsigned VictimIdxBits = 3;
  localparam int unsigned SnoopStages = 4;
  localparam int unsigned DataReadLatency = 2;

  typedef logic [SetIdxBits-1:0] set_idx_t;
  typedef logic [WayBits-1:0] way_idx_t;
  typedef logic [MshrIdxBits-1:0] mshr_idx_t;
  typedef logic [VictimIdxBits-1:0] victim_idx_t;

  // Per-line state held in both tag copies; valid when tokens or prio is set,
  // and tokens == 0 with prio set is a leaving way
  typedef struct packed {
    token_count_t tokens;
    logic         prio;
    logic         dirty;
    logic         l1_present;
    logic         l1_unique;
  } line_state_t;

  typedef struct packed {
    line_addr_t  addr;
    line_state_t state;
  } tag_way_t;

  // Field mask of a core-side tag write
  typedef struct packed {
    logic tag;
    logic tokens;
    logic prio;
    logic dirty;
    logic l1_present;
    logic l1_unique;
  } tag_mask_t;

  // Every core-side write names its whole line in addr. A write of L1 bits
  // (and dirty) without the tag is dropped when its way was filled with
  // another line after the writer chose the way.
  typedef struct packed {
    line_addr_t  addr;
    way_idx_t    way;
    tag_mask_t   mask;
    line_state_t state;
  } tag_update_t;

  // Tag write taken by the tag array in the previous cycle
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    way_idx_t   way;
  } tag_fill_t;

  // Snoop-side tag write (token, prio and leaving changes only)
  typedef struct packed {
    logic         valid;
    line_addr_t   addr;
    way_idx_t     way;
    token_count_t tokens;
    logic         prio;
  } snoop_tag_write_t;

  // A line in one of the snoop pipeline's stages
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
  } busy_line_t;

  // Lines with a data message in an outbound queue, one bit per group of lines.
  // Bit 0 of a line address picks the ring, so the group starts at bit 1.
  localparam int unsigned QueuedGroups = 32;
  localparam int unsigned QueuedGroupBits = $clog2(QueuedGroups);

  typedef logic [QueuedGroups-1:0] queued_lines_t;
  typedef logic [QueuedGroupBits-1:0] queued_group_t;

  function automatic queued_group_t queued_group(line_addr_t addr);
    return addr[QueuedGroupBits:1];
  endfunction

  // Each group counts its queued data messages in two epochs, and every data
  // message keeps the epoch it was pushed in. A waiting request flips its
  // group's epoch and then waits for the old one to empty, and for the
  // messages of its own line queued after the flip.
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
  } queued_push_t;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    logic       epoch;
  } queued_left_t;

  typedef struct packed {
    queued_lines_t       queued;
    queued_lines_t       epoch;
    queued_lines_t [1:0] empty;
    queued_left_t        left;
  } queued_view_t;

  // MSHR state seen by the stop, the snoop engine and the core port. The full
  // bit is set once a miss has taken MERGES core requests.
  typedef struct packed {
    logic           valid;
    logic           outstanding;
    line_addr_t     addr;
    way_idx_t       way;
    ring_req_kind_e kind;
    logic           take_all;
    logic           take_prio;
    logic           take_copy;
    logic           store_recorded;
    logic           mergeable;
    logic           full;
  } mshr_view_t;

  typedef enum logic [1:0] {
    ALLOC_GETS    = 2'd0,
    ALLOC_GETM    = 2'd1,
    ALLOC_COLLECT = 2'd2
  } alloc_kind_e;

  typedef struct packed {
    alloc_kind_e    kind;
    line_addr_t     addr;
    way_idx_t       way;
    core_id_t       core_id;
    core_req_kind_e core_kind;
    line_state_t    state;
    logic           data_in_array;
    victim_idx_t    victim;
  } mshr_alloc_t;

  typedef struct packed {
    mshr_idx_t      idx;
    core_id_t       core_id;
    core_req_kind_e core_kind;
  } mshr_merge_t;

  // A token or data message taken at the stop for an MSHR
  typedef struct packed {
    logic         valid;
    mshr_idx_t    idx;
    logic         copy;
    logic         has_data;
    token_count_t tokens;
    logic         prio;
    logic         dirty;
    logic         store_pending;
    stop_id_t     fdest;
    stop_id_t     dest;
    line_data_t   data;
  } mshr_take_t;

  // The MSHR file applies a take one cycle after the stop decided it. Until
  // then the stop decides from the view as this function leaves it, and the
  // entry checks the take against the same view: P makes a requestor take
  // everything, and data ends its copying.
  function automatic mshr_view_t view_after_take(mshr_view_t view, mshr_take_t tok,
                                                 mshr_take_t data);
    mshr_view_t seen;
    logic prio_in;
    logic data_in;
    prio_in = (tok.valid && !tok.copy && tok.prio) || (data.valid && !data.copy && data.prio);
    data_in = (tok.valid && tok.has_data) || (data.valid && data.has_data);
    seen = view;
    if (prio_in) begin
      seen.take_all  = view.take_all || view.take_prio;
      seen.take_prio = 1'b0;
    end
    if (prio_in || data_in) begin
      seen.take_copy = 1'b0;
    end
    return seen;
  endfunction

  // A request seen by an outstanding MSHR
  typedef struct packed {
    logic      valid;
    mshr_idx_t idx;
    stop_id_t  source;
    logic      write;
  } mshr_record_t;

  // New cache state of a line whose MSHR is allocated but not yet outstanding
  typedef struct packed {
    logic        valid;
    mshr_idx_t   idx;
    line_state_t state;
  } mshr_holder_t;

  // Own request removed after its revolution
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
  } req_back_t;

  // Victim entries, seen by the snoop engine and the core port; prepared once
  // the L1 has been probed and the line is in the victim buffer
  typedef struct packed {
    logic        valid;
    logic        unsent;
    logic        prepared;
    line_addr_t  addr;
    way_idx_t    way;
    line_state_t state;
  } victim_view_t;

  typedef struct packed {
    line_addr_t  addr;
    way_idx_t    way;
    line_state_t state;
  } victim_req_t;

  typedef struct packed {
    logic        valid;
    victim_idx_t idx;
  } victim_event_t;

  // Outbound token or data message, waiting in the per-ring queue
  typedef enum logic [1:0] {
    SRC_NONE   = 2'd0,
    SRC_ARRAY  = 2'd1,
    SRC_VICTIM = 2'd2
  } data_src_e;

  typedef struct packed {
    line_addr_t   addr;
    stop_id_t     dest;
    stop_id_t     fdest;
    token_count_t tokens;
    logic         prio;
    logic         dirty;
    logic         store_pending;
    data_src_e    data_src;
    way_idx_t     way;
    victim_idx_t  victim;
    logic         free_way;
  } out_desc_t;

  // Probe service of the core port
  typedef enum logic [1:0] {
    PROBER_SNOOP0 = 2'd0,
    PROBER_SNOOP1 = 2'd1,
    PROBER_MSHR   = 2'd2,
    PROBER_EVICT  = 2'd3
  } prober_e;

  localparam int unsigned Probers = 4;

  // Probes held from their take until their L1 bits are written, answered and
  // written in one order. The snoop engine's dirty-line records rely on it.
  localparam int unsigned ProbeEntries = 4;

  // A prober names each of its probes, and the done pulse returns the name.
  // The widest name is an MSHR index.
  localparam int unsigned ProbeTagBits = MshrIdxBits;

  typedef logic [ProbeTagBits-1:0] probe_tag_t;

  typedef struct packed {
    line_addr_t  addr;
    way_idx_t    way;
    probe_kind_e kind;
    probe_tag_t  tag;
  } probe_req_t;

  typedef struct packed {
    logic       valid;
    probe_tag_t tag;
    logic       had_copy;
    logic       dirty;
  } probe_done_t;

  // Data array ports
  typedef struct packed {
    logic        valid;
    data_src_e   src;
    line_addr_t  addr;
    way_idx_t    way;
    victim_idx_t victim;
  } data_snoop_read_t;

  typedef struct packed {
    line_addr_t addr;
    way_idx_t   way;
  } data_line_ref_t;

  typedef struct packed {
    line_addr_t addr;
    way_idx_t   way;
    line_data_t data;
  } data_fill_t;

  typedef struct packed {
    line_addr_t addr;
    way_idx_t   way;
    logic       beat;
    beat_data_t data;
  } data_beat_write_t;

  typedef struct packed {
    line_addr_t  addr;
    way_idx_t    way;
    victim_idx_t victim;
  } victim_capture_t;

  // Error events towards the register block
  // The address belongs to the error that the unit offers for capture, the one
  // of the lowest kind bit set.
  typedef logic [ErrorKinds-1:0] error_kinds_t;

  typedef struct packed {
    error_kinds_t kinds;
    line_addr_t   addr;
  } error_event_t;

  function automatic error_kinds_t error_bit(error_kind_e kind);
    return error_kinds_t'(1) << kind;
  endfunction

  function automatic error_event_t error_of(error_kind_e kind, line_addr_t addr);
    error_event_t event_out;
    event_out.kinds = error_bit(kind);
    event_out.addr  = addr;
    return event_out;
  endfunction

  function automatic error_kind_e error_first_kind(error_kinds_t kinds);
    error_kind_e first;
    first = ERR_TOKEN_COUNT;
    for (int k = ErrorKinds - 1; k >= 0; k--) begin
      if (kinds[k]) begin
        first = error_kind_e'(k);
      end
    end
    return first;
  endfunction

  // Two events of one unit and cycle, the first winning a tie of kinds
  function automatic error_event_t error_merge(error_event_t first, error_event_t second);
    error_event_t merged;
    error_kinds_t lowest;
    merged.kinds = first.kinds | second.kinds;
    lowest = merged.kinds & ~(merged.kinds - error_kinds_t'(1));
    if ((first.kinds & lowest) != '0) begin
      merged.addr = first.addr;
    end else begin
      merged.addr = second.addr;
    end
    return merged;
  endfunction

  // Event counter pulses
  typedef struct packed {
    logic hit;
    logic miss;
    logic snoop_response;
    logic forward;
    logic eviction;
    logic collect;
    logic ret;
  } event_pulses_t;

endpackage
