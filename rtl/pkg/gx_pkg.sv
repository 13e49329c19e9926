// Guadix-NoC shared types, build configurations and helper functions
package gx_pkg;

  // Fixed limits
  localparam int unsigned MaxNodes = 16;
  localparam int unsigned NumPorts = 5;
  localparam int unsigned NumVcs = 4;
  localparam int unsigned NumBulkVcs = 2;
  localparam int unsigned CoordWidth = 3;
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned LocalIdWidth = 4;
  localparam int unsigned TagWidth = 6;
  localparam int unsigned TimestampWidth = 16;
  localparam int unsigned AnchorTimeoutWidth = 8;
  localparam int unsigned AnchorTimeoutDefault = 16;
  localparam int unsigned MaxPacketBeats = 16;
  localparam int unsigned MaxPacketFlits = MaxPacketBeats + 1;

  // Router ports
  typedef enum logic [2:0] {
    PortNorth = 3'd0,
    PortEast  = 3'd1,
    PortSouth = 3'd2,
    PortWest  = 3'd3,
    PortLocal = 3'd4
  } gx_port_e;

  // Virtual channels
  typedef logic [1:0] gx_vc_t;
  localparam gx_vc_t VcReqCrit = 2'd0;
  localparam gx_vc_t VcReqBulk = 2'd1;
  localparam gx_vc_t VcRespCrit = 2'd2;
  localparam gx_vc_t VcRespBulk = 2'd3;

  // Endpoint data widths
  typedef enum logic [1:0] {
    EpWidth64  = 2'd0,
    EpWidth128 = 2'd1,
    EpWidth256 = 2'd2,
    EpWidth512 = 2'd3
  } gx_ep_width_e;

  // Build configuration
  typedef struct packed {
    int unsigned MeshX;
    int unsigned MeshY;
    int unsigned FlitWidth;
    int unsigned VcDepth;
    int unsigned LinkStages;
    int unsigned RobSlots;
    int unsigned ReadTags;
    int unsigned WriteTags;
    int unsigned NumIds;
    int unsigned NumRegions;
    int unsigned RetIdShare;
    int unsigned RespStageSlots;
    int unsigned InitWrStageSlots;
    int unsigned WrStageBulk;
    int unsigned WrStageCrit;
    int unsigned CritReadQueue;
    int unsigned AxiIdWidth;
    logic [MaxNodes-1:0][1:0] InitWidth;
    logic [MaxNodes-1:0][1:0] TgtWidth;
    logic [MaxNodes-1:0] InitAsync;
    logic [MaxNodes-1:0] TgtAsync;
  } gx_cfg_t;

  // Endpoint port widths of the shipped builds, node 0 in the rightmost entry
  localparam logic [MaxNodes-1:0][1:0] LargeInitWidth = {
    2'd3, 2'd2, 2'd1, 2'd0, 2'd2, 2'd2, 2'd2, 2'd2,
    2'd2, 2'd2, 2'd2, 2'd2, 2'd3, 2'd2, 2'd1, 2'd0
  };
  localparam logic [MaxNodes-1:0][1:0] LargeTgtWidth = {
    2'd2, 2'd2, 2'd2, 2'd3, 2'd2, 2'd2, 2'd2, 2'd2,
    2'd2, 2'd2, 2'd2, 2'd2, 2'd3, 2'd2, 2'd1, 2'd0
  };
  localparam logic [MaxNodes-1:0][1:0] SmallInitWidth = {
    24'd0, 2'd3, 2'd2, 2'd1, 2'd0
  };
  localparam logic [MaxNodes-1:0][1:0] SmallTgtWidth = {
    24'd0, 2'd0, 2'd1, 2'd3, 2'd2
  };

  localparam gx_cfg_t GxCfgLarge = '{
    MeshX: 4,
    MeshY: 4,
    FlitWidth: 256,
    VcDepth: 4,
    LinkStages: 0,
    RobSlots: 128,
    ReadTags: 64,
    WriteTags: 64,
    NumIds: 16,
    NumRegions: 16,
    RetIdShare: 16,
    RespStageSlots: 256,
    InitWrStageSlots: 32,
    WrStageBulk: 34,
    WrStageCrit: 96,
    CritReadQueue: 48,
    AxiIdWidth: 8,
    InitWidth: LargeInitWidth,
    TgtWidth: LargeTgtWidth,
    InitAsync: 16'b1010_0101_1010_0101,
    TgtAsync: 16'b0101_1010_0101_1010
  };

  localparam gx_cfg_t GxCfgSmall = '{
    MeshX: 2,
    MeshY: 2,
    FlitWidth: 128,
    VcDepth: 4,
    LinkStages: 0,
    RobSlots: 32,
    ReadTags: 64,
    WriteTags: 64,
    NumIds: 16,
    NumRegions: 8,
    RetIdShare: 4,
    RespStageSlots: 32,
    InitWrStageSlots: 32,
    WrStageBulk: 34,
    WrStageCrit: 48,
    CritReadQueue: 16,
    AxiIdWidth: 8,
    InitWidth: SmallInitWidth,
    TgtWidth: SmallTgtWidth,
    InitAsync: 16'b0000_0000_0000_0110,
    TgtAsync: 16'b0000_0000_0000_1001
  };

  // Test-only variants with every port on the mesh clock
  function automatic gx_cfg_t gx_same_clock(gx_cfg_t cfg);
    gx_cfg_t result;
    result = cfg;
    result.InitAsync = '0;
    result.TgtAsync = '0;
    return result;
  endfunction

  localparam gx_cfg_t GxCfgLargeSameClk = gx_same_clock(GxCfgLarge);
  localparam gx_cfg_t GxCfgSmallSameClk = gx_same_clock(GxCfgSmall);

  // Derived sizes
  function automatic int unsigned gx_num_nodes(gx_cfg_t cfg);
    return cfg.MeshX * cfg.MeshY;
  endfunction

  function automatic int unsigned gx_side_width(gx_cfg_t cfg);
    return cfg.FlitWidth / 8;
  endfunction

  function automatic int unsigned gx_payload_width(gx_cfg_t cfg);
    return cfg.FlitWidth + cfg.FlitWidth / 8;
  endfunction

  function automatic int unsigned gx_ep_bits(gx_ep_width_e width);
    return 64 << width;
  endfunction

  // Flit control fields, carried beside the payload on every link
  typedef struct packed {
    logic   valid;
    gx_vc_t vc;
    logic   head;
    logic   tail;
  } gx_flit_ctl_t;

  // Reverse wires of a link, with the same pipeline delay as the flits
  typedef struct packed {
    logic [NumVcs-1:0]     credit;
    logic [NumBulkVcs-1:0] anchor_req;
  } gx_link_rev_t;

  // Packet kinds
  typedef enum logic [1:0] {
    MsgReadReq   = 2'd0,
    MsgWriteReq  = 2'd1,
    MsgReadResp  = 2'd2,
    MsgWriteResp = 2'd3
  } gx_msg_e;

  typedef logic [CoordWidth-1:0] gx_coord_t;

  // Head flit fields, placed in the low bits of the payload
  typedef struct packed {
    logic [AddrWidth-1:0]      addr;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic [3:0]                cache;
    logic [2:0]                prot;
    logic [3:0]                qos;
    logic                      split_first;
    logic                      split_last;
    logic [1:0]                resp;
    logic [TimestampWidth-1:0] timestamp;
    logic [3:0]                beats_m1;
    logic [TagWidth-1:0]       tag;
    logic [LocalIdWidth-1:0]   local_id;
    logic                      crit;
    gx_msg_e                   msg;
    gx_coord_t                 src_x;
    gx_coord_t                 src_y;
    gx_coord_t                 dst_x;
    gx_coord_t                 dst_y;
    gx_port_e                  port;
  } gx_head_t;

  localparam int unsigned HeadWidth = $bits(gx_head_t);

  // Address region, in 4 KB pages
  localparam int unsigned PageWidth = AddrWidth - 12;
  localparam int unsigned NodeWidth = 4;

  typedef struct packed {
    logic                 enable;
    logic [NodeWidth-1:0] target;
    logic [PageWidth-1:0] base;
    logic [PageWidth-1:0] limit;
  } gx_region_t;

  // Error log events, kinds as in the register map
  typedef enum logic [2:0] {
    ErrNone      = 3'd0,
    ErrDecode    = 3'd1,
    ErrSlverr    = 3'd2,
    ErrDecerr    = 3'd3,
    ErrUnknownId = 3'd4,
    ErrExokay    = 3'd5
  } gx_err_kind_e;

  typedef struct packed {
    logic                 valid;
    gx_err_kind_e         kind;
    logic [NodeWidth-1:0] node;
    logic                 write;
    logic                 crit;
    logic [AddrWidth-1:0] addr;
  } gx_err_t;

  // Dimension-ordered XY route from (x, y) to (dst_x, dst_y)
  function automatic gx_port_e gx_xy_route(gx_coord_t x, gx_coord_t y, gx_coord_t dst_x,
                                           gx_coord_t dst_y);
    if (dst_x > x) return PortEast;
    if (dst_x < x) return PortWest;
    if (dst_y > y) return PortNorth;
    if (dst_y < y) return PortSouth;
    return PortLocal;
  endfunction

  // Route at the router beyond output port `port` of router (x, y)
  function automatic gx_port_e gx_lookahead_route(gx_coord_t x, gx_coord_t y, gx_port_e port,
                                                  gx_coord_t dst_x, gx_coord_t dst_y);
    gx_coord_t next_x;
    gx_coord_t next_y;
    next_x = x;
    next_y = y;
    case (port)
      PortNorth: next_y = y + 1'b1;
      PortEast:  next_x = x + 1'b1;
      PortSouth: next_y = y - 1'b1;
      PortWest:  next_x = x - 1'b1;
      default:   return PortLocal;
    endcase
    return gx_xy_route(next_x, next_y, dst_x, dst_y);
  endfunction

  // Critical VCs are 0 and 2, bulk VCs 1 and 3
  function automatic logic gx_vc_is_crit(gx_vc_t vc);
    return ~vc[0];
  endfunction

  // Bulk VC index (0 for VC 1, 1 for VC 3) used by the anchor request wires
  function automatic logic gx_bulk_index(gx_vc_t vc);
    return vc[1];
  endfunction

endpackage
