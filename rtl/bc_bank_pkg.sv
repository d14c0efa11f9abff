package bc_bank_pkg;

  import bc_pkg::*;

  typedef enum logic [2:0] {
    MOD_NONE,
    MOD_OR_PEND,
    MOD_CLEAR_PEND,
    MOD_OR_EN,
    MOD_CLEAR_EN,
    MOD_WRITE_PEND,
    MOD_WRITE_EN
  } modify_e;

  typedef enum logic [1:0] {
    REPLY_NONE,
    REPLY_PEND,
    REPLY_EN
  } reply_e;

  // operation as issued into the pipeline
  typedef struct packed {
    logic has_row;
    logic rescan;
    logic freg;
    modify_e modify;
    reply_e reply;
    logic [LOCAL_W-1:0] local_file;
    logic [WORD_W-1:0] word;
    logic [ROW_W-1:0] row;
    logic [DATA_W-1:0] mask;
    file_reg_e reg_sel;
    logic [TAG_W-1:0] tag;
    logic [SET_COUNT_W-1:0] sets;
  } op_info_t;

  // read stage, loaded by the issue stage
  typedef struct packed {
    op_info_t op;
    logic read;
    logic from_modify;
    logic from_write;
    logic from_capture;
    logic [DATA_W-1:0] capture_pend;
    logic [DATA_W-1:0] capture_en;
  } read_stage_t;

  // Row and file of an operation in S1, S2 or S3, for the forwarding lookup and
  // the claim interlock. The set and corrected flags feed cover points only.
  typedef struct packed {
    logic valid;
    logic has_row;
    logic set;
    logic corrected;
    logic [LOCAL_W-1:0] local_file;
    logic [ROW_W-1:0] row;
  } flight_t;

endpackage
