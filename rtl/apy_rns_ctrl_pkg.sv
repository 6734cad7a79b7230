// Job record and stream tokens inside the RNS control unit
package apy_rns_ctrl_pkg;

  import apy_host_pkg::RING_W;
  import apy_rns_pkg::*;

  // Host addresses and strides in 256-byte units, their low bits being checked zero
  localparam int unsigned UNIT_ADDR_W = 56;
  localparam int unsigned STRIDE_W = 24;
  localparam int unsigned CYCLES_W = 32;

  typedef struct packed {
    logic [STRIDE_W-1:0]    poly_stride;
    logic [STRIDE_W-1:0]    limb_stride;
    logic [UNIT_ADDR_W-1:0] base;
  } rns_walk_group_t;

  // Checked descriptor as the job table keeps it
  typedef struct packed {
    logic [31:0]                  job_tag;
    logic [RING_W-1:0]            ring;
    logic                         desc_error;
    rns_op_e                      op;
    logic                         fence;
    logic [TILES_W-1:0]           tiles;
    logic [SOURCES_W-1:0]         terms;
    logic [LIMBS_W-1:0]           limbs;
    logic [UNIT_ADDR_W-1:0]       table_addr;
    rns_walk_group_t [GROUPS-1:0] group;
  } rns_job_t;

  // One unit of a job, or the end of the job, passed from one stream walker to the next
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             end_marker;
  } rns_token_t;

endpackage
