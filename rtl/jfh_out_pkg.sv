package jfh_out_pkg;
  import jfh_pkg::*;

  // word window between the walker and the beat stage
  localparam int BUF_DEPTH = 8;
  localparam int BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int SLOT_W = BUF_PTR_W + 1;
  localparam int OFFSET_W = $clog2(KEEP_W);
  localparam int ITEM_DEPTH = 4;
  localparam int SEG_DEPTH = 2;

  // positions count bytes from the byte before the current word
  localparam int POS_W = AREA_LEN_W + 2;
  localparam int WIDE_W = COUNT_W + 2;
  localparam int FIELDS_PER_WORD = 3;

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    jfh_rec_kind_e kind;
    slot_t slot;
    logic next_word;
    logic [OFFSET_W-1:0] offset;
    logic [COUNT_W-1:0] length;
    logic empty;
    jfh_status_t status;
  } jfh_out_item_t;

  // the trim is added behind the segment queue, off the cut-through start path
  typedef struct packed {
    feed_t feed;
    seq_t seq;
    logic [COUNT_W-1:0] trim;
    logic [WORD_W-1:0] aux;
    logic buffered;
  } jfh_out_seg_t;

endpackage
