// Types private to the snoop engine
package tst_snoop_pkg;

  // Issue window between the queue RAM and the ring
  localparam int unsigned PoolEntries = 8;
  localparam int unsigned PoolIdxBits = $clog2(PoolEntries);

  // Queued messages that passing requests still change. Every such message
  // answers an outstanding request of another agent, or goes home from a
  // victim entry or a return buffer entry that stays allocated until it has
  // left, so the table is sized to that sum and never fills. Indices are sized
  // for the largest build.
  localparam int unsigned OpenIdxBits = 8;
  localparam int unsigned OpenReserve = 4;

  function automatic int unsigned open_table_size(tst_pkg::tst_cfg_t cfg);
    return (tst_pkg::cfg_agents(cfg) - 1) * cfg.MSHRS + cfg.VICTIMS + cfg.RETURN_ENTRIES;
  endfunction

  // Lines read from the data array and not yet injected
  localparam int unsigned DataBuffers = 2;

  // Lines a dirty L1 answer made dirty here, kept until the tags show it. A
  // record is dropped for a newer one only after that many newer answers, by
  // which time the probe service has written the older answer's tag.
  localparam int unsigned DirtyLines = tst_pkg::ProbeEntries;

  typedef logic [PoolIdxBits-1:0] pool_idx_t;
  typedef logic [OpenIdxBits-1:0] open_idx_t;

  // Return buffer entries are named in descriptors
  localparam int unsigned MaxReturns = 4;
  localparam int unsigned RetIdxBits = $clog2(MaxReturns);

  typedef logic [RetIdxBits-1:0] ret_idx_t;

  // A descriptor as it waits in the outbound queue
  typedef struct packed {
    tst_pkg::out_desc_t   desc;
    logic                 probe;
    tst_pkg::probe_kind_e probe_kind;
    logic                 victim_wait;
    logic                 victim_release;
    logic                 turn;
    logic                 ret_valid;
    ret_idx_t             ret_idx;
    logic                 open_valid;
    open_idx_t            open_idx;
    logic                 epoch;
  } snoop_desc_t;

  // How a passing request changes a queued message of its line
  typedef enum logic [1:0] {
    OPEN_PRIO      = 2'd0,  // fdest goes further, a writer sets store-pending
    OPEN_HAND_ON   = 2'd1,  // a reader moves dest and fdest further, a writer sets store-pending
    OPEN_TURN      = 2'd2,  // a writer turns a victim message or a return to itself
    OPEN_TURN_PRIO = 2'd3   // any request turns a victim or return with P, which then answers it
  } open_kind_e;

  typedef struct packed {
    logic                valid;
    logic                open;
    open_kind_e          kind;
    tst_pkg::line_addr_t addr;
    tst_pkg::stop_id_t   dest;
    tst_pkg::stop_id_t   fdest;
    logic                store_pending;
  } open_entry_t;

  typedef struct packed {
    tst_pkg::stop_id_t source;
    logic              write;
  } open_merge_t;

  // A return waiting in the buffer; a queued one waits for its re-injection
  // to leave the stop
  typedef struct packed {
    logic                  valid;
    logic                  looking;
    logic                  queued;
    tst_pkg::line_addr_t   addr;
    tst_pkg::token_count_t tokens;
  } return_entry_t;

endpackage
