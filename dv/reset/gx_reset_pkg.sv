// Data patterns and handshake records of the reset testbench
package gx_reset_pkg;
  import gx_axi_pkg::*;

  typedef enum int {
    ResetMesh      = 0,
    ResetInitiator = 1,
    ResetTarget    = 2
  } reset_kind_e;

  // Subordinate memory before any write
  function automatic logic [7:0] fresh_byte(longint addr);
    return 8'(addr) ^ 8'(addr >> 8) ^ 8'hA5;
  endfunction

  // Byte that every write of the tests puts at its address
  function automatic logic [7:0] write_byte(longint addr);
    return 8'(addr * 29 + (addr >> 8) * 7 + 60);
  endfunction

  typedef struct {
    int      id;
    longint  addr;
    int      len;
    int      size;
    int      burst;
    realtime shown;
    realtime taken;
  } ax_rec_t;

  typedef struct {
    int           id;
    logic [1:0]   resp;
    logic [511:0] data;
    logic         last;
    realtime      taken;
  } rsp_rec_t;

endpackage
