// Page allocator types

package pbm_page_pkg;
  import pbm_pkg::*;

  typedef logic [PAGE_BLOCK_BITS:0] block_count_t;

  typedef struct packed {
    page_t       next;
    logic        poisoned;
    page_block_t first_bad;
  } page_link_t;

  // Blocks run from the head position up to, not including, the tail
  // position. A chain that is live holds at least one block.
  typedef struct packed {
    page_t        head_page;
    page_block_t  head_block;
    page_t        tail_page;
    block_count_t tail_block;
    page_count_t  pages;
  } chain_t;

  typedef enum logic [2:0] {
    SPLICE_IDLE,
    SPLICE_DRAIN,
    SPLICE_READ,
    SPLICE_WRITE,
    SPLICE_SETTLE
  } splice_step_e;

endpackage
