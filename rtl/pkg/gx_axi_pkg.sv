// AXI4 channel and bundle types for the shipped builds
package gx_axi_pkg;

  import gx_pkg::AddrWidth;

  localparam int unsigned IdWidth = 8;

  // Address channel, shared by AW and AR
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } gx_axi_ax_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
  } gx_axi_b_t;

  // 512-bit bundles, the width of every top-level port
  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } gx_axi_w512_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [511:0]       data;
    logic [1:0]         resp;
    logic               last;
  } gx_axi_r512_t;

  typedef struct packed {
    gx_axi_ax_t   aw;
    logic         aw_valid;
    gx_axi_w512_t w;
    logic         w_valid;
    logic         b_ready;
    gx_axi_ax_t   ar;
    logic         ar_valid;
    logic         r_ready;
  } gx_axi_req512_t;

  typedef struct packed {
    logic         aw_ready;
    logic         w_ready;
    logic         b_valid;
    gx_axi_b_t    b;
    logic         ar_ready;
    logic         r_valid;
    gx_axi_r512_t r;
  } gx_axi_rsp512_t;

  // 256-bit bundles, the flit width of the large build
  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } gx_axi_w256_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [255:0]       data;
    logic [1:0]         resp;
    logic               last;
  } gx_axi_r256_t;

  typedef struct packed {
    gx_axi_ax_t   aw;
    logic         aw_valid;
    gx_axi_w256_t w;
    logic         w_valid;
    logic         b_ready;
    gx_axi_ax_t   ar;
    logic         ar_valid;
    logic         r_ready;
  } gx_axi_req256_t;

  typedef struct packed {
    logic         aw_ready;
    logic         w_ready;
    logic         b_valid;
    gx_axi_b_t    b;
    logic         ar_ready;
    logic         r_valid;
    gx_axi_r256_t r;
  } gx_axi_rsp256_t;

  // 128-bit bundles, the flit width of the small build
  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } gx_axi_w128_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [127:0]       data;
    logic [1:0]         resp;
    logic               last;
  } gx_axi_r128_t;

  typedef struct packed {
    gx_axi_ax_t   aw;
    logic         aw_valid;
    gx_axi_w128_t w;
    logic         w_valid;
    logic         b_ready;
    gx_axi_ax_t   ar;
    logic         ar_valid;
    logic         r_ready;
  } gx_axi_req128_t;

  typedef struct packed {
    logic         aw_ready;
    logic         w_ready;
    logic         b_valid;
    gx_axi_b_t    b;
    logic         ar_ready;
    logic         r_valid;
    gx_axi_r128_t r;
  } gx_axi_rsp128_t;

endpackage
