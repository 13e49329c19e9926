// Region table decode of a request address, lowest matching region first
module gx_init_decode
  import gx_pkg::*;
#(
  parameter gx_cfg_t Cfg = GxCfgSmall,
  parameter int unsigned MyX = 0,
  parameter int unsigned MyY = 0
) (
  input  gx_region_t [Cfg.NumRegions-1:0] regions,
  input  logic       [     AddrWidth-1:0] addr,
  output logic                            hit,
  output gx_coord_t                       dst_x,
  output gx_coord_t                       dst_y,
  output gx_port_e                        port,
  output logic       [               2:0] tgt_bytes_log
);

  localparam int unsigned NumNodes = Cfg.MeshX * Cfg.MeshY;
  localparam int unsigned NodeIndexWidth = (NumNodes > 1) ? $clog2(NumNodes) : 1;

  if (NumNodes > MaxNodes || (NumNodes & (NumNodes - 1)) != 0) begin : g_nodes_check
    $error("Mesh of %0d nodes must be a power of two up to %0d", NumNodes, MaxNodes);
  end

  // Node coordinates and target port widths of the build
  typedef struct packed {
    gx_coord_t  x;
    gx_coord_t  y;
    logic [2:0] bytes_log;
  } node_info_t;

  function automatic node_info_t node_info(int unsigned node);
    node_info_t result;
    result.x = gx_coord_t'(node % Cfg.MeshX);
    result.y = gx_coord_t'(node / Cfg.MeshX);
    result.bytes_log = 3'd3 + 3'(Cfg.TgtWidth[node]);
    return result;
  endfunction

  logic       [Cfg.NumRegions-1:0] match;
  logic       [     NodeWidth-1:0] target;
  node_info_t [      NumNodes-1:0] nodes;
  node_info_t                      info;
  logic       [     PageWidth-1:0] page;

  assign page = addr[AddrWidth-1:12];

  // Page compares as a tree of less and equal pairs. Written as <=, synthesis
  // built a ripple chain that took a third of the period.
  localparam int unsigned CompareLevels = $clog2(PageWidth);
  localparam int unsigned CompareBits = 1 << CompareLevels;

  function automatic logic page_at_most(logic [PageWidth-1:0] low, logic [PageWidth-1:0] high);
    logic [CompareBits-1:0] less;
    logic [CompareBits-1:0] equal;
    less  = '0;
    equal = '1;
    for (int i = 0; i < PageWidth; i++) begin
      less[i]  = !low[i] && high[i];
      equal[i] = low[i] == high[i];
    end
    for (int level = 0; level < CompareLevels; level++) begin
      for (int i = 0; i < (CompareBits >> (level + 1)); i++) begin
        less[i]  = less[2*i+1] || (equal[2*i+1] && less[2*i]);
        equal[i] = equal[2*i+1] && equal[2*i];
      end
    end
    return less[0] || equal[0];
  endfunction

  for (genvar k = 0; k < Cfg.NumRegions; k++) begin : g_region
    assign match[k] = regions[k].enable && page_at_most(
        regions[k].base, page
    ) && page_at_most(
        page, regions[k].limit
    );
  end

  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    assign nodes[n] = node_info(n);
  end

  // Lowest index wins
  always_comb begin
    target = '0;
    for (int k = Cfg.NumRegions - 1; k >= 0; k--) begin
      if (match[k]) target = regions[k].target;
    end
  end

  assign hit           = |match;
  assign info          = nodes[target[NodeIndexWidth-1:0]];
  assign dst_x         = info.x;
  assign dst_y         = info.y;
  assign tgt_bytes_log = info.bytes_log;
  assign port          = gx_xy_route(gx_coord_t'(MyX), gx_coord_t'(MyY), info.x, info.y);

  // The page offset, and target bits 3:2 in a mesh of four nodes, go unused
  logic unused_bits;
  assign unused_bits = ^{target, addr[11:0]};

endmodule
