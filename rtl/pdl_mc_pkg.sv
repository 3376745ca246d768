// Types and configurations of the motion-compensation engine.
package pdl_mc_pkg;

  import pdl_pkg::SlotW;
  import pdl_pkg::BlkXW;
  import pdl_pkg::BlkYW;
  import pdl_pkg::pdl_plane_e;

  // CONFIGURATION
  typedef struct packed {
    int unsigned NumPorts;       // read ports, 2 to 8, even
    int unsigned SampleW;        // largest bit depth, 8 or 10
    int unsigned MaxWidth;       // luma samples
    int unsigned MaxHeight;      // luma lines
    int unsigned PortFifoDepth;  // answers per read port
    // A pipe that is not at the head of the order holds a whole small PU
    // (16 beats of a 4x8 PU) so that it keeps filtering meanwhile.
    int unsigned OutFifoDepth;   // beats per pipe
    int unsigned OrderDepth;     // commands in flight
    int unsigned JobDepth;       // jobs queued per pipe
  } pdl_mc_cfg_t;

  localparam pdl_mc_cfg_t McCfgSmall = '{
      NumPorts: 4,
      SampleW: 8,
      MaxWidth: 1920,
      MaxHeight: 1088,
      PortFifoDepth: 40,
      OutFifoDepth: 16,
      OrderDepth: 16,
      JobDepth: 6
  };

  localparam pdl_mc_cfg_t McCfgLarge = '{
      NumPorts: 8,
      SampleW: 10,
      MaxWidth: 3840,
      MaxHeight: 2176,
      PortFifoDepth: 40,
      OutFifoDepth: 16,
      OrderDepth: 16,
      JobDepth: 6
  };

  // Two of these share the small frame store's four read ports
  localparam pdl_mc_cfg_t McCfgDual = '{
      NumPorts: 2,
      SampleW: 8,
      MaxWidth: 1920,
      MaxHeight: 1088,
      PortFifoDepth: 40,
      OutFifoDepth: 16,
      OrderDepth: 16,
      JobDepth: 6
  };

  // FIXED WIDTHS
  localparam int unsigned McIdW = 8;  // command id
  localparam int unsigned McPosW = 12;  // PU position, luma samples
  localparam int unsigned McSizeW = 7;  // PU width or height, 4 to 64
  localparam int unsigned McMvW = 16;  // quarter luma samples
  localparam int unsigned McWeightW = 9;
  localparam int unsigned McOffsetW = 12;
  localparam int unsigned McDenomW = 3;
  localparam int unsigned McLog2WdW = 4;  // denominator + 14 - bit depth
  localparam int unsigned McFracW = 3;  // quarter (luma) or eighth (chroma)
  localparam int unsigned McWinW = 16;  // signed window origin, plane samples
  localparam int unsigned McLastW = 12;  // last column or row of a plane
  localparam int unsigned McLanes = 8;  // outputs per segment and per beat
  localparam int unsigned McSegSamples = 15;  // window samples per segment (luma)
  localparam int unsigned McSampleW = 10;  // sample field inside the engine
  localparam int unsigned McInterW = 16;  // horizontal stage result
  localparam int unsigned McPredW = 17;  // predSamples
  localparam int unsigned McRowW = 6;  // row within the PU's plane
  localparam int unsigned McColW = 6;  // first column of a beat
  localparam int unsigned McCountW = 4;  // valid samples in a beat, 1 to 8
  localparam int unsigned McWinRowW = 7;  // window row, 0 to 70
  localparam int unsigned McSegW = 3;  // segment within a window row
  localparam int unsigned McPipes = 2;

  // COMMAND
  typedef struct packed {
    logic signed [McMvW-1:0] x;
    logic signed [McMvW-1:0] y;
  } pdl_mc_mv_t;

  typedef struct packed {
    logic signed [McWeightW-1:0] weight;  // -128 to 255
    logic signed [McOffsetW-1:0] offset;  // scaled to the bit depth
  } pdl_mc_wt_t;

  typedef struct packed {
    logic             pred;
    logic [SlotW-1:0] slot;
    pdl_mc_mv_t       mv;
    pdl_mc_wt_t [2:0] wt;    // by plane: luma, Cb, Cr
  } pdl_mc_list_t;

  typedef struct packed {
    logic [McIdW-1:0]    id;
    logic [McPosW-1:0]   x;
    logic [McPosW-1:0]   y;
    logic [McSizeW-1:0]  w;
    logic [McSizeW-1:0]  h;
    logic                explicit;
    logic [McDenomW-1:0] luma_denom;
    logic [McDenomW-1:0] chroma_denom;
    pdl_mc_list_t [1:0]  list;          // L1, L0
  } pdl_mc_cmd_t;

  // OUTPUT BEAT
  typedef enum logic [1:0] {
    McDone    = 2'd0,
    McReadErr = 2'd1,
    McIllegal = 2'd2
  } pdl_mc_status_e;

  typedef struct packed {
    logic [McIdW-1:0]        id;
    pdl_plane_e              plane;
    logic [McRowW-1:0]       row;
    logic [McColW-1:0]       col;
    logic [McCountW-1:0]     count;
    logic                    err;
    logic                    last;
    pdl_mc_status_e          status;
    logic [McLanes-1:0][7:0] samples;  // sample 0 in the lowest bits
  } pdl_mc_beat8_t;

  typedef struct packed {
    logic [McIdW-1:0]        id;
    pdl_plane_e              plane;
    logic [McRowW-1:0]       row;
    logic [McColW-1:0]       col;
    logic [McCountW-1:0]     count;
    logic                    err;
    logic                    last;
    pdl_mc_status_e          status;
    logic [McLanes-1:0][9:0] samples;  // sample 0 in the lowest bits
  } pdl_mc_beat10_t;

  // JOBS
  // A job is one list and one plane of a PU. The fields the filter and the
  // weighting need travel with every segment.
  typedef struct packed {
    pdl_plane_e                  plane;
    logic                        bi;        // paired with the other pipe
    logic                        pu_last;   // last job of the PU in this pipe
    logic [McFracW-1:0]          frac_x;
    logic [McFracW-1:0]          frac_y;
    logic [McSizeW-1:0]          w;         // outputs per row, plane samples
    logic [McSizeW-1:0]          h;         // output rows
    logic                        explicit;
    logic [McLog2WdW-1:0]        log2wd;
    logic signed [McWeightW-1:0] weight;
    logic signed [McOffsetW-1:0] offset;
  } pdl_mc_info_t;

  typedef struct packed {
    pdl_mc_info_t             info;
    logic [SlotW-1:0]         slot;
    logic signed [McWinW-1:0] ox;      // window origin, plane samples
    logic signed [McWinW-1:0] oy;
    logic [McLastW-1:0]       last_x;  // last column of the plane
    logic [McLastW-1:0]       last_y;  // last row of the plane
    logic [BlkXW-1:0]         bx0;     // clamped block range
    logic [BlkXW-1:0]         bx1;
    logic [BlkYW-1:0]         by0;
    logic [BlkYW-1:0]         by1;
  } pdl_mc_job_t;

  // One fetched block, as the port answered it
  typedef struct packed {
    logic                                            err;
    logic [pdl_pkg::BlockSamples-1:0][McSampleW-1:0] samples;
  } pdl_mc_blk_t;

  // Band to filter: window samples of one segment of one window row
  typedef struct packed {
    pdl_mc_info_t                           info;
    logic                                   first;    // first segment of the job
    logic                                   last;     // last segment of the job
    logic [McWinRowW-1:0]                   row;      // window row
    logic [McSegW-1:0]                      seg;      // segment within the row
    logic                                   err;
    logic [McSegSamples-1:0][McSampleW-1:0] samples;
  } pdl_mc_seg_t;

  // Filter to weighting: one segment of predSamples
  typedef struct packed {
    pdl_mc_info_t                           info;
    logic [McRowW-1:0]                      row;    // output row in the plane of the PU
    logic [McColW-1:0]                      col;
    logic [McCountW-1:0]                    count;
    logic                                   last;   // last segment of the job
    logic                                   err;
    logic signed [McLanes-1:0][McPredW-1:0] pred;
  } pdl_mc_pred_t;

  // Weighting to output: one weighted beat of a pipe
  typedef struct packed {
    pdl_plane_e                        plane;
    logic [McRowW-1:0]                 row;
    logic [McColW-1:0]                 col;
    logic [McCountW-1:0]               count;
    logic                              err;
    logic                              pu_last;  // last beat of the PU
    logic [McLanes-1:0][McSampleW-1:0] samples;
  } pdl_mc_obeat_t;

  // Order queue: which pipe produces each command, in command order
  typedef enum logic [1:0] {
    McFromPipe0 = 2'd0,  // uni on pipe 0, or bi (weighted beats leave on pipe 0)
    McFromPipe1 = 2'd1,
    McFromNone  = 2'd2   // illegal command, one beat made by the output unit
  } pdl_mc_src_e;

  typedef struct packed {
    logic [McIdW-1:0] id;
    pdl_mc_src_e      src;
  } pdl_mc_order_t;

  // Register-side events of one clock
  typedef struct packed {
    logic               cmd_accepted;
    logic               cmd_illegal;
    logic [3:0]         blocks_requested;  // request handshakes this clock, 0 to 8
    logic [3:0]         read_errors;       // error answers this clock, 0 to 8
    logic               out_held;          // beat valid and not taken
    logic [McPipes-1:0] fetch_wait;        // band waiting on a block for its filter
    logic               pu_done;           // last beat of a command taken
    logic [McIdW-1:0]   pu_id;
    pdl_mc_status_e     pu_status;
  } pdl_mc_events_t;

endpackage
