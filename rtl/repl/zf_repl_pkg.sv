// Replacement engine types

package zf_repl_pkg;
  import zf_pkg::*;

  // List changes per cycle, and RAM writes per cycle and RAM
  localparam int unsigned CHANGES = 2;

  // Head and the next two IDs behind it
  localparam int unsigned AHEAD = 3;
  localparam int unsigned AHEAD_W = 2;

  // State word {member, pool, referenced}. A cleared word names no pool.
  localparam int unsigned STATE_W = POOL_W + 2;
  localparam int unsigned STATE_MEMBER = STATE_W - 1;

  // Damaged words found in one cycle: four refills of each of two RAMs, the
  // slow operation's three words and three tag-bit reads
  localparam int unsigned ERRORS_W = 4;

  // Damaged words of the lists in one cycle, by place: the next and state
  // refills of every pool, a reference, then the slow operation's state,
  // next and previous words, which share its tag ID
  localparam int unsigned DAMAGED_NEXT = 0;
  localparam int unsigned DAMAGED_STATE = DAMAGED_NEXT + POOLS;
  localparam int unsigned DAMAGED_REF = DAMAGED_STATE + POOLS;
  localparam int unsigned DAMAGED_SLOW = DAMAGED_REF + 1;
  localparam int unsigned LIST_WORDS = DAMAGED_SLOW + 3;
  localparam int unsigned LIST_IDS = DAMAGED_SLOW + 1;

  // References in the pipe of the lists: two wait for their state read and
  // two reads are in flight. Their referenced-bit writes are not held back by
  // the room check, so the state RAM keeps room of its own for them.
  localparam int unsigned REF_WAIT = 2;
  localparam int unsigned REF_WRITES = REF_WAIT + 2;

  // Operations whose words are fetched ahead: the two oldest
  localparam int unsigned FETCHES = 2;

  // Read ports: one refill per pool, then the slow operations
  localparam int unsigned LIST_READS = POOLS + 1;
  localparam int unsigned SLOW_PORT = POOLS;

  localparam int unsigned BACKLOG_W = 8;

  typedef logic [POOL_COUNT_W-1:0] zf_repl_count_t;
  typedef logic [AHEAD_W-1:0] zf_repl_ahead_t;

  // A pool's generation advances whenever the pool is cut at a damaged word
  localparam int unsigned GENERATION_W = 4;
  typedef logic [GENERATION_W-1:0] zf_repl_generation_t;

  // Previous link word. An append stores the pool's generation beside the
  // link, so a member lost behind a cut is told apart from a listed one.
  typedef struct packed {
    zf_repl_generation_t generation;
    zf_tag_id_t          id;
  } zf_repl_prev_t;

  localparam int unsigned PREV_W = $bits(zf_repl_prev_t);

  // One pool list: the head and the IDs behind it with their reference bits,
  // the tail, the occupancy and the refill reads in flight
  typedef struct packed {
    zf_tag_id_t [AHEAD-1:0] ahead;
    logic [AHEAD-1:0]       referenced;
    logic [AHEAD-1:0]       known;
    zf_repl_ahead_t         filled;
    zf_tag_id_t             tail;
    zf_repl_count_t         count;
    logic                   next_busy;
    logic                   state_busy;
    zf_repl_ahead_t         state_pos;
    zf_repl_generation_t    generation;
  } zf_repl_list_t;

  // Head of one pool as the sequencer and the search see it
  typedef struct packed {
    zf_tag_id_t     id;
    logic           referenced;
    logic           ready;
    zf_repl_count_t count;
  } zf_repl_head_t;

  // One list change: unlink the head of the source pool, append an ID at the
  // tail of the destination pool, or both
  typedef struct packed {
    logic       valid;
    logic       unlink;
    logic       append;
    zf_pool_t   source;
    zf_pool_t   dest;
    zf_tag_id_t tag_id;
    logic       referenced;
  } zf_repl_change_t;

  // Block that changed pool, before its tag bits are read
  typedef struct packed {
    zf_tag_id_t tag_id;
    zf_pool_t   pool;
  } zf_repl_move_t;

  // Operations that read the links of their tag first
  typedef enum logic {
    SLOW_REMOVE,
    SLOW_REPLACE
  } zf_repl_slow_e;

endpackage
