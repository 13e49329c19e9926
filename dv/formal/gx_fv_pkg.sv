// Settings of one mesh proof, chosen by defines in its .sby file
`ifndef GX_FV_MESH_X
`define GX_FV_MESH_X 2
`endif
`ifndef GX_FV_MESH_Y
`define GX_FV_MESH_Y 1
`endif
`ifndef GX_FV_LINK_STAGES
`define GX_FV_LINK_STAGES 0
`endif
`ifndef GX_FV_MAX_FLITS
`define GX_FV_MAX_FLITS 17
`endif
`ifndef GX_FV_VCS
`define GX_FV_VCS 4'b1111
`endif
`ifndef GX_FV_EJECT_LIMIT
`define GX_FV_EJECT_LIMIT 0
`endif
`ifndef GX_FV_INJECT_LIMIT
`define GX_FV_INJECT_LIMIT 0
`endif
`ifndef GX_FV_RESET_IN_TRAFFIC
`define GX_FV_RESET_IN_TRAFFIC 1
`endif
`ifndef GX_FV_ANCHOR_TIMEOUT
`define GX_FV_ANCHOR_TIMEOUT -1
`endif
`ifndef GX_FV_ANCHOR_EN
`define GX_FV_ANCHOR_EN -1
`endif
`ifndef GX_FV_SOURCES
`define GX_FV_SOURCES 16'hffff
`endif
`ifndef GX_FV_DESTINATIONS
`define GX_FV_DESTINATIONS 16'hffff
`endif
`ifndef GX_FV_CRIT_BOUND
`define GX_FV_CRIT_BOUND 0
`endif
`ifndef GX_FV_BULK_BOUND
`define GX_FV_BULK_BOUND 0
`endif
`ifndef GX_FV_OPPOSITE_BOUND
`define GX_FV_OPPOSITE_BOUND 0
`endif
`ifndef GX_FV_OPPOSITE_IDLE
`define GX_FV_OPPOSITE_IDLE 0
`endif
`ifndef GX_FV_COROLLARY_BOUND
`define GX_FV_COROLLARY_BOUND 0
`endif
`ifndef GX_FV_OPPOSITE_SPLIT
`define GX_FV_OPPOSITE_SPLIT 0
`endif
`ifndef GX_FV_IDLE_PROVED
`define GX_FV_IDLE_PROVED 0
`endif
`ifndef GX_FV_QUIET_DATA
`define GX_FV_QUIET_DATA 0
`endif
`ifndef GX_FV_WITNESS
`define GX_FV_WITNESS 0
`endif
`ifndef GX_FV_CHECKS
`define GX_FV_CHECKS 8'h00
`endif

package gx_fv_pkg;
  import gx_pkg::*;

  // Property groups, one bit each in FvChecks
  localparam int unsigned CheckCredit = 0;
  localparam int unsigned CheckOwn = 1;
  localparam int unsigned CheckAnchor = 2;
  localparam int unsigned CheckLink = 3;
  localparam int unsigned CheckProgress = 4;
  localparam int unsigned CheckOpposite = 5;
  localparam int unsigned CheckState = 6;
  localparam int unsigned CheckRelease = 7;

  // Mesh and traffic of this proof
  localparam int unsigned FvMeshX = `GX_FV_MESH_X;
  localparam int unsigned FvMeshY = `GX_FV_MESH_Y;
  localparam int unsigned FvLinkStages = `GX_FV_LINK_STAGES;
  localparam int unsigned FvMaxFlits = `GX_FV_MAX_FLITS;
  localparam logic [NumVcs-1:0] FvVcs = `GX_FV_VCS;
  localparam logic [MaxNodes-1:0] FvSources = `GX_FV_SOURCES;
  localparam logic [MaxNodes-1:0] FvDestinations = `GX_FV_DESTINATIONS;

  // Ejector credit within this many cycles of holding a flit, 0 for no limit
  localparam int unsigned FvEjectLimit = `GX_FV_EJECT_LIMIT;

  // An open packet sends its next flit within this many cycles of holding a credit, 0 for no limit
  localparam int unsigned FvInjectLimit = `GX_FV_INJECT_LIMIT;

  // Payload bits that no router reads held at zero, to shorten the deeper bounded runs
  localparam bit FvQuietData = `GX_FV_QUIET_DATA;

  // Reset may return at any cycle
  localparam bit FvResetInTraffic = `GX_FV_RESET_IN_TRAFFIC;

  // Fixed anchor timeout, or -1 for a free setting that may change in any cycle
  localparam int FvAnchorTimeout = `GX_FV_ANCHOR_TIMEOUT;

  // Anchoring off (0) or on (1) at every port, or -1 for a free enable per port and cycle
  localparam int FvAnchorEnable = `GX_FV_ANCHOR_EN;

  localparam logic [7:0] FvChecks = `GX_FV_CHECKS;

  // Turn the covers of the opposite-order case into assertions that the case never happens, so
  // that a bit-level engine can find the witness trace faster than a cover run
  localparam bit FvWitness = `GX_FV_WITNESS;

  // Forwarding bounds of critical and bulk flits and of the opposite-order case, 0 for none
  localparam int unsigned FvCritBound = `GX_FV_CRIT_BOUND;
  localparam int unsigned FvBulkBound = `GX_FV_BULK_BOUND;
  localparam int unsigned FvOppositeBound = `GX_FV_OPPOSITE_BOUND;

  // Idle lemma of the opposite-order case split by route stage
  localparam bit FvOppositeSplit = `GX_FV_OPPOSITE_SPLIT;

  // Take the idle lemmas of the opposite-order case as assumptions, because a proof of their own
  // covers them under the same settings
  localparam bit FvIdleProved = `GX_FV_IDLE_PROVED;

  // Progress corollary bound, 0 for none
  localparam int unsigned FvCorollaryBound = `GX_FV_COROLLARY_BOUND;

  // Longest run without a move in the opposite-order case, for its ranking lemmas, 0 for none
  localparam int unsigned FvOppositeIdle = `GX_FV_OPPOSITE_IDLE;

  // Test-only build with narrow flits to keep the state small. Of the head only the low fields
  // (port up to crit) fit into the 18 payload bits, and the routers read no others. The RTL
  // still selects HeadWidth bits, so the proofs read it with the range warning turned off.
  function automatic gx_cfg_t gx_fv_cfg();
    gx_cfg_t cfg;
    cfg = GxCfgSmall;
    cfg.MeshX = FvMeshX;
    cfg.MeshY = FvMeshY;
    cfg.FlitWidth = 16;
    cfg.LinkStages = FvLinkStages;
    cfg.VcDepth = 4 + 2 * FvLinkStages;
    return cfg;
  endfunction

  localparam gx_cfg_t FvCfg = gx_fv_cfg();

  // Node beyond a router-to-router output port, or -1 on an outward edge and the local port
  function automatic int gx_fv_neighbour(gx_cfg_t cfg, int node, int port);
    int x;
    int y;
    x = node % int'(cfg.MeshX);
    y = node / int'(cfg.MeshX);
    case (port)
      0: y++;
      1: x++;
      2: y--;
      3: x--;
      default: return -1;
    endcase
    if (x < 0 || y < 0 || x >= int'(cfg.MeshX) || y >= int'(cfg.MeshY)) return -1;
    return y * int'(cfg.MeshX) + x;
  endfunction

  // Output port that leads somewhere: a neighbour or the local port
  function automatic logic gx_fv_port_used(gx_cfg_t cfg, int node, gx_port_e port);
    if (port == PortLocal) return 1'b1;
    if (port > PortLocal) return 1'b0;
    return gx_fv_neighbour(cfg, node, int'(port)) >= 0;
  endfunction

  // Input port of the neighbour that faces output port `port`
  function automatic int gx_fv_facing(int port);
    return (port + 2) % 4;
  endfunction

endpackage
