// =============================================================================
// flw_regs_pkg.sv : register offsets, reset values and config bundles
// =============================================================================

package flw_regs_pkg;

  // Constants and fields are kept in aligned columns
  // verilog_format: off

  import flw_pkg::*;

  // ===========================================================================
  // Offsets
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL          = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_BANK_SWITCH   = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS    = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE    = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_SYNC_CFG      = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_FE_CFG        = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ITR_CFG       = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_EQ_CFG        = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_DET_CFG       = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_LDPC_CFG      = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_TA_CFG        = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_TRAIN_CTRL    = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_ZONE_BASE     = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_PRECOMP_BASE  = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_ITR_TAPS_BASE = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_EQ_SHADOW     = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_EQ_ACTIVE     = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_TARGET_SHADOW = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_TARGET_ACTIVE = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_PRED_SHADOW   = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_PRED_ACTIVE   = 12'h180;
  localparam logic [APB_ADDR_W-1:0] REG_LIMIT_SHADOW  = 12'h1C0;
  localparam logic [APB_ADDR_W-1:0] REG_LIMIT_ACTIVE  = 12'h1C4;
  localparam logic [APB_ADDR_W-1:0] REG_AVG_CTRL      = 12'h1D0;
  localparam logic [APB_ADDR_W-1:0] REG_AVG_LBA_LO    = 12'h1D4;
  localparam logic [APB_ADDR_W-1:0] REG_AVG_LBA_HI    = 12'h1D8;
  localparam logic [APB_ADDR_W-1:0] REG_AVG_STATUS    = 12'h1DC;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_BASE     = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_CLEAR    = 12'h22C;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_CTRL     = 12'h230;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLES        = 12'h234;
  localparam logic [APB_ADDR_W-1:0] REG_TRAIN_PASSES  = 12'h238;
  localparam logic [APB_ADDR_W-1:0] REG_TRAIN_SKIPPED = 12'h23C;
  localparam logic [APB_ADDR_W-1:0] REG_WR_LAST       = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_WRITTEN   = 12'h244;
  localparam logic [APB_ADDR_W-1:0] REG_AVG_MERGED    = 12'h248;
  localparam logic [APB_ADDR_W-1:0] REG_AVG_UNMERGED  = 12'h24C;
  localparam logic [APB_ADDR_W-1:0] REG_SERVO_CFG     = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_SERVO_BASE    = 12'h304;

  // ===========================================================================
  // Fixed values and resets
  // ===========================================================================

  localparam logic [31:0] ID_VALUE          = 32'h464C_5752;
  localparam logic [31:0] VERSION_VALUE     = 32'h0001_0000;
  localparam logic [31:0] SYNC_CFG_RESET    = 32'h0000_0302;
  localparam logic [31:0] LDPC_CFG_RESET    = 32'h0000_0006;
  localparam logic [31:0] ZONE_CTRL_RESET   = 32'h008C_3A06;
  localparam logic [15:0] PRECOMP_RESET     = 16'h0220;
  localparam logic [31:0] LIMIT_RESET       = 32'h001E_0A03;
  localparam logic [31:0] TRAIN_CTRL_RESET  = 32'h0008_0A40;
  localparam logic [31:0] TRAIN_CTRL_MASK   = 32'h00FF_0FF1;
  localparam logic [31:0] AVG_CTRL_RESET    = 32'h0000_4000;
  localparam logic [31:0] AVG_CTRL_MASK     = 32'h0000_FF01;  // CLEAR is not stored

  // Unit words whose fields are given in the unit sections
  localparam logic [31:0] FE_CFG_RESET      = 32'h1279_1580;
  localparam logic [31:0] ITR_CFG_RESET     = 32'hB800_1163;
  localparam logic [31:0] ITR_TAPS_RESET    = 32'h0608_4004;
  localparam logic [31:0] EQ_CFG_RESET      = 32'h0000_0042;
  localparam logic [31:0] DET_CFG_RESET     = 32'h0001_0808;
  localparam logic [31:0] TA_CFG_RESET      = 32'h0032_1030;
  localparam logic [31:0] SERVO_CFG_RESET   = 32'h0000_0002;
  localparam logic [31:0] TARGET_RESET      = 32'h0000_010A;
  // Taps 6 to 9 of an MMSE design for PW50/T of 1.0 sampled at bit centres
  localparam logic [FIR_TAPS-1:0][TAP_W-1:0] EQ_TAPS_RESET = {
    8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h0E, 8'h52,
    8'hF3, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00
  };
  localparam logic [31:0] PRED_RESET        = 32'h0040_0000;

  // ADC samples per bit of zone z in Q2.22: round(8 / (4 + 3z/7) * 2^22)
  localparam logic [23:0] ZONE_FREQ_RESET [ZONES] = '{
    24'h80_0000, 24'h73_9CE7, 24'h69_6969, 24'h60_DD68,
    24'h59_999A, 24'h53_594D, 24'h4D_E9BD, 24'h49_2492
  };

  localparam int unsigned IRQ_BITS = 12;

  typedef enum int unsigned {
    IRQ_DONE    = 0,
    IRQ_FAILED  = 1,
    IRQ_NO_SYNC = 2,
    IRQ_OVERRUN = 3,
    IRQ_LOST    = 4,
    IRQ_WRITE   = 5,
    IRQ_ITR     = 6,
    IRQ_SERVO   = 7,
    IRQ_TA      = 8,
    IRQ_FORCED  = 9,
    IRQ_BANK    = 10,
    IRQ_AVG     = 11
  } irq_bit_e;

  // ===========================================================================
  // Configuration toward the units
  // ===========================================================================

  typedef struct packed {
    logic [ZONE_W-1:0]    zone;
    logic                 lms_en;
    logic                 ta_en;
    logic [23:0]          freq;
    logic [CTLE_W-1:0]    ctle;
    logic [ROW_W-1:0]     last_pass_row;
    logic [ROW_W-1:0]     release_row;
    logic [15:0]          precomp;
    logic [31:0]          sync_cfg;
    logic [31:0]          fe_cfg;
    logic [31:0]          itr_cfg;
    logic [31:0]          itr_taps;
    logic [31:0]          eq_cfg;
    logic [31:0]          det_cfg;
    logic [31:0]          ldpc_cfg;
    logic [31:0]          ta_cfg;
    logic [31:0]          servo_cfg;
  } cfg_t;

  // Servo results of one wedge
  typedef struct packed {
    logic [15:0]          track;
    logic [15:0]          wedge;
    logic [3:0][15:0]     burst;
    logic [15:0]          pes;
    logic                 am_missed;
  } servo_result_t;

  // verilog_format: on
endpackage
