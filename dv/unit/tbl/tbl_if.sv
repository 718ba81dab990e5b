// Pins of the sur_tbl under test, plus error injection and a view of the buffer
interface tbl_if (
  input logic clk
);
  import tbl_params_pkg::*;

  logic                rst_n;
  logic                rd_en;
  logic [AW-1:0]       rd_addr;
  logic                rd_valid;
  logic [DATA_W-1:0]   rd_data;
  logic                rd_single;
  logic                rd_double;
  logic                wr_en;
  logic [AW-1:0]       wr_addr;
  logic [DATA_W-1:0]   wr_data;
  logic                scrub_en;
  logic                scrub_hold;
  logic                scrub_lap;
  logic                scrub_valid;
  logic [AW-1:0]       scrub_result_addr;
  logic                scrub_single;
  logic                scrub_double;
  logic [CHECK_W-1:0]  scrub_syndrome;
  logic                err_valid;
  logic [AW-1:0]       err_addr;
  logic                err_double;
  logic [CHECK_W-1:0]  err_syndrome;
  logic                err_scrub;
  logic                stall_req;
  logic                init_done;

  // bit flips in a bank macro, carried out by the testbench top on each count
  int                  inject_count;
  int                  inject_bank;
  int                  inject_row;
  int                  inject_a;
  int                  inject_b;

  // buffer occupancy, for statistics only
  int                  buffer_count;

  // scrub reads as the table takes them, and the walk address they take
  logic                scrub_take;
  logic [AW-1:0]       scrub_walk_addr;
  logic                scrub_report_waiting;

  // scrub write-backs done, and dropped for a newer write: before the word
  // reached the queue, or from the queue for a direct or a buffered write
  int                  writebacks;
  int                  drops_early;
  int                  drops_direct;
  int                  drops_buffered;

  // read-after-write cases reached, counted by the testbench top
  int                  raw_direct;
  int                  raw_parked;
  int                  raw_coalesced;
  int                  raw_drain_rewrite;
  int                  raw_drain_same;
  int                  raw_drain_before;
endinterface
