// APB layouts and the registers that every register bench reads. Icarus does
// not read pra_pkg, so they are restated here, and each bench checks the
// layouts against its port widths.

typedef struct packed {
  logic [11:0] paddr;
  logic [2:0]  pprot;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
} apb_req_t;

typedef struct packed {
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
} apb_rsp_t;

// REGISTERS
localparam logic [11:0] RegId = 12'h000;
localparam logic [11:0] RegBuild = 12'h004;
localparam logic [11:0] RegJobPush = 12'h028;
localparam logic [11:0] RegPushCause = 12'h02C;
localparam logic [11:0] RegQueue = 12'h030;
localparam logic [11:0] RegStatus = 12'h040;
localparam logic [11:0] RegIrqEnable = 12'h044;
localparam logic [11:0] RegRobHwm = 12'h04C;
localparam logic [11:0] RegCntRefused = 12'h098;
localparam logic [11:0] RegUnmapped = 12'hFFC;
localparam logic [31:0] IdValue = 32'h5052_0100;
localparam int unsigned PushRefused = 5;  // status bit
localparam int unsigned ApbError = 7;
