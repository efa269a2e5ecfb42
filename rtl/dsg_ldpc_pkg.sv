// Decoder widths, control words and schedule lookup

package dsg_ldpc_pkg;

  import dsg_pkg::*;
  import dsg_code_pkg::*;

  // Widths of the schedule and of the layer fields
  localparam int unsigned IDX_W = 6;
  localparam int unsigned ROT_W = $clog2(CIRC);
  localparam int unsigned EDGE_W = $clog2(CODE_EDGES + 1);
  localparam int unsigned LAYER_W = $clog2(CODE_ROWS);
  localparam int unsigned Q_BANKS = 3;
  localparam int unsigned Q_BANK_W = 2;
  localparam int unsigned COL_SPAN = 1 << COL_IDX_W;
  localparam int unsigned APP_BANK_W = $clog2(APP_BANKS);
  localparam int unsigned APP_ADDR_W = $clog2(APP_BANK_DEPTH);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_ITER,
    ST_WB,
    ST_DONE
  } state_e;

  // One circulant of the schedule
  typedef struct packed {
    logic [COL_IDX_W-1:0]  col;
    logic [ROT_W-1:0]      shift;
    logic [APP_BANK_W-1:0] bank;
    logic [APP_ADDR_W-1:0] addr;
  } sched_t;

  // Control of one circulant on the read side
  typedef struct packed {
    logic                 valid;
    logic [COL_IDX_W-1:0] col;
    logic [ROT_W-1:0]     shift;
    logic [LAYER_W-1:0]   layer;
    logic [IDX_W-1:0]     pos;
    logic                 last;
    logic [EDGE_W-1:0]    edge_index;
    logic [Q_BANK_W-1:0]  qbank;
    logic                 zero;
  } rd_ctl_t;

  // Control of one circulant on the write side
  typedef struct packed {
    logic                  valid;
    logic [COL_IDX_W-1:0]  col;
    logic [ROT_W-1:0]      back_shift;
    logic [APP_BANK_W-1:0] bank;
    logic [APP_ADDR_W-1:0] addr;
    logic [LAYER_W-1:0]    layer;
    logic [IDX_W-1:0]      pos;
    logic                  last;
  } wr_ctl_t;

  // Column index bounded to the tables, which have CODE_COLS entries
  function automatic logic [COL_IDX_W-1:0] table_col(input logic [COL_IDX_W-1:0] col);
    return (32'(col) < CODE_COLS) ? col : '0;
  endfunction

  function automatic sched_t sched_entry(input logic [EDGE_W-1:0] index);
    logic [EDGE_W-1:0] n;
    n = (32'(index) < CODE_EDGES) ? index : '0;
    sched_entry.col = COL_IDX_W'(SCHED_COL[n]);
    sched_entry.shift = ROT_W'(SCHED_SHIFT[n]);
    sched_entry.bank = APP_BANK_W'(SCHED_BANK[n]);
    sched_entry.addr = APP_ADDR_W'(SCHED_ADDR[n]);
  endfunction

endpackage
