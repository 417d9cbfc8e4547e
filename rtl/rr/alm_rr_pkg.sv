// =============================================================================
// alm_rr_pkg.sv : rate recovery row, flush and bank types
// =============================================================================

package alm_rr_pkg;

  import alm_pkg::*;

  localparam int MAX_ROWS = 8;
  localparam int ROW_INDEX_W = $clog2(MAX_ROWS);
  localparam int LANE_BITS = $clog2(GROUP_LANES);

  // position in filler-free and buffer coordinates
  typedef struct packed {
    logic [NCB_W-1:0]  q;
    logic [WORD_W-1:0] word;
    logic [ZC_W-1:0]   lane;
  } pos_t;

  // per-CB walk constants
  typedef struct packed {
    logic [NCB_W-1:0]  ncb_last;
    logic [NCB_W-1:0]  fill_last;
    logic              fill_edge;
    logic [ZC_W-1:0]   zc_last;
    logic [WORD_W-1:0] jump_word;
    logic [WORD_W-1:0] wrap_word;
  } walk_t;

  // one word of new LLRs on its way to the bank of its CB buffer
  typedef struct packed {
    logic [BUF_W-1:0]                  buffer;
    logic [WORD_W-1:0]                 word;
    logic [GROUP_W-1:0]                group;
    logic [GROUP_LANES-1:0]            mask;
    logic [GROUP_LANES-1:0][LLR_W-1:0] llr;
  } flush_t;

  // a flush inside its bank pipeline
  typedef struct packed {
    logic [BUF_W-1:0]                  buffer;
    logic [WORD_W-1:0]                 word;
    logic [GROUP_LANES-1:0]            mask;
    logic [GROUP_LANES-1:0][LLR_W-1:0] llr;
  } bank_op_t;

  typedef logic [GROUP_LANES-1:0][ACC_W-1:0] bank_word_t;

  // ---------------------------------------------------------------------------
  // Walk and combining steps
  // ---------------------------------------------------------------------------

  function automatic pos_t step(pos_t current, walk_t walk);
    pos_t following;
    following.q    = current.q + 1'b1;
    following.word = current.word;
    following.lane = current.lane + 1'b1;
    if (current.q == walk.ncb_last) begin
      following.q    = '0;
      following.word = walk.wrap_word;
      following.lane = '0;
    end else if (walk.fill_edge && current.q == walk.fill_last) begin
      following.word = walk.jump_word;
      following.lane = '0;
    end else if (current.lane == walk.zc_last) begin
      following.word = current.word + 1'b1;
      following.lane = '0;
    end
    return following;
  endfunction

  function automatic logic [GROUP_W-1:0] group_of(logic [ZC_W-1:0] lane);
    return GROUP_W'(lane >> LANE_BITS);
  endfunction

  function automatic logic same_place(logic [WORD_W-1:0] word, logic [ZC_W-1:0] lane,
                                      logic [WORD_W-1:0] other_word, logic [ZC_W-1:0] other_lane);
    return (word == other_word) && (group_of(lane) == group_of(other_lane));
  endfunction

  function automatic flush_t merge(flush_t entry, logic [LANE_BITS-1:0] slot,
                                   logic [LLR_W-1:0] llr);
    flush_t merged;
    merged            = entry;
    merged.mask[slot] = 1'b1;
    merged.llr[slot]  = llr;
    return merged;
  endfunction

  function automatic flush_t single(logic [WORD_W-1:0] word, logic [ZC_W-1:0] lane,
                                    logic [LLR_W-1:0] llr);
    flush_t entry;
    entry.buffer = '0;
    entry.word   = word;
    entry.group  = group_of(lane);
    entry.mask   = '0;
    entry.llr    = '0;
    return merge(entry, LANE_BITS'(lane), llr);
  endfunction

endpackage
