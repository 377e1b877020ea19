// Internal types of the tributary buffer.
package am_tbuf_pkg;

  import am_pkg::*;

  localparam int unsigned POOL_W = 7;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned HELD_W = 5;
  localparam int unsigned PART_W = 3;
  localparam int unsigned CHAINS_W = 5;

  typedef enum logic [1:0] {
    TAIL_RING     = 2'd0,
    TAIL_POOL     = 2'd1,
    TAIL_POOL_END = 2'd2
  } am_tbuf_tail_e;

  // Cell of a ring: page (5 * slot + part), word, and page index from the ring start
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [PART_W-1:0] part;
    logic [1:0] word;
    logic [TBUF_PAGE_W-1:0] index;
  } am_tbuf_pos_t;

  // Pool chain inserted in front of a ring cell
  typedef struct packed {
    logic valid;
    logic armed;  // the head has passed pos since the chain was made
    am_tbuf_pos_t pos;
    logic [POOL_W-1:0] first;
  } am_tbuf_split_t;

  typedef struct packed {
    logic recenter;
    logic [GEN_W-1:0] gen;
    logic [FILL_W-1:0] count;
    logic [HELD_W-1:0] held;
    logic [CHAINS_W-1:0] chains;
    logic head_pool;
    logic [POOL_W-1:0] head_page;
    logic [1:0] head_word;
    am_tbuf_pos_t head_pos;
    am_tbuf_split_t split;
    am_tbuf_tail_e tail_mode;
    logic [POOL_W-1:0] tail_page;
    logic [1:0] tail_word;
    am_tbuf_pos_t tail_pos;
    am_tbuf_pos_t back_pos;  // where the tail rejoins the ring
    logic [POOL_W-1:0] last_page;  // newest pool page of the tail
  } am_tbuf_ctx_t;

  typedef struct packed {
    am_tbuf_pos_t start;
    logic [TBUF_PAGE_W-1:0] last;  // ring pages minus one
  } am_tbuf_ring_t;

  // Per pool page: the next page of its chain, or the chain that follows it
  typedef struct packed {
    logic link_valid;
    logic [POOL_W-1:0] link;
    logic split_valid;
    am_tbuf_pos_t split_pos;
    logic [POOL_W-1:0] split_first;
  } am_tbuf_chain_t;

  typedef struct packed {
    logic [7:0] addr;
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    logic sof;
  } am_tbuf_tag_t;

endpackage
