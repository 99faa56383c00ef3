// Register offsets and field constants shared by the control unit.
package mxl_ctrl_pkg;

  typedef logic [mxl_pkg::ApbAddrW-1:0] reg_addr_t;
  typedef logic [mxl_pkg::ApbDataW-1:0] reg_data_t;

  // REGISTER OFFSETS
  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegVersion = 12'h004;
  localparam reg_addr_t RegCfgPorts = 12'h008;
  localparam reg_addr_t RegCfgSlice = 12'h00C;
  localparam reg_addr_t RegCfgTables = 12'h010;
  localparam reg_addr_t RegCfgIngress = 12'h014;
  localparam reg_addr_t RegCfgMisc = 12'h018;
  localparam reg_addr_t RegStatus = 12'h01C;
  localparam reg_addr_t RegCtrl = 12'h020;
  localparam reg_addr_t RegXbarCtrl = 12'h024;
  localparam reg_addr_t RegPfCtrl = 12'h028;
  localparam reg_addr_t RegMshrThreshold = 12'h02C;
  localparam reg_addr_t RegWrWatermark = 12'h030;
  localparam reg_addr_t RegWrAge = 12'h034;
  localparam reg_addr_t RegScrubCtrl = 12'h038;
  localparam reg_addr_t RegScrubInterval = 12'h03C;
  localparam reg_addr_t RegWayDisable = 12'h040;
  localparam reg_addr_t RegPwrStatus = 12'h044;
  localparam reg_addr_t RegTrimStatus = 12'h048;
  localparam reg_addr_t RegMaintCtrl = 12'h050;
  localparam reg_addr_t RegMaintStatus = 12'h054;
  localparam reg_addr_t RegMaintFirstLo = 12'h058;
  localparam reg_addr_t RegMaintFirstHi = 12'h05C;
  localparam reg_addr_t RegMaintLastLo = 12'h060;
  localparam reg_addr_t RegMaintLastHi = 12'h064;
  localparam reg_addr_t RegMaintPart = 12'h068;
  localparam reg_addr_t RegMaintSetWay = 12'h06C;
  localparam reg_addr_t RegPwrWake = 12'h074;
  localparam reg_addr_t RegIrqStatus = 12'h080;
  localparam reg_addr_t RegIrqEnable = 12'h084;
  localparam reg_addr_t RegCntCtrl = 12'h088;
  localparam reg_addr_t RegErrStatus = 12'h090;
  localparam reg_addr_t RegErrAddrLo = 12'h094;
  localparam reg_addr_t RegErrAddrHi = 12'h098;
  localparam reg_addr_t RegErrLoc = 12'h09C;
  localparam reg_addr_t RegErrInfo = 12'h0A0;
  localparam reg_addr_t RegErrCount = 12'h0C0;  // nine words, one per kind
  localparam reg_addr_t RegPartBase = 12'h100;  // WAYS and CFG per partition
  localparam reg_addr_t RegCntBase = 12'h400;  // 64 bytes per partition

  // FIELDS
  localparam int unsigned NumErrKinds = 9;
  localparam int unsigned NumCounters = 5;  // hit, miss, evict, prefetch, prefetch hit
  localparam int unsigned CounterW = 48;
  localparam int unsigned IrqMaintBit = 16;
  localparam int unsigned MaintStartBit = 31;

  typedef enum logic [2:0] {
    CntHit      = 3'd0,
    CntMiss     = 3'd1,
    CntEvict    = 3'd2,
    CntPrefetch = 3'd3,
    CntPfHit    = 3'd4
  } counter_e;

endpackage
