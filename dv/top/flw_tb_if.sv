// =============================================================================
// flw_tb_if.sv : top-level bench signals
// =============================================================================

interface flw_tb_if
  import flw_pkg::*;
(
    input logic clk
);

  logic                                   rst_n;

  // ADC and analog control
  logic [       LANES-1:0][    ADC_W-1:0] adc_data;
  logic [       VGA_W-1:0]                vga_code;
  logic [      CTLE_W-1:0]                ctle_code;

  // Write bus
  logic                                   wb_valid;
  logic                                   wb_ready;
  logic [       LANES-1:0]                wb_nrz;
  logic [       LANES-1:0][PRECOMP_W-1:0] wb_precomp;

  // Gates and descriptor
  logic                                   read_gate;
  logic                                   write_gate;
  logic                                   servo_gate;
  logic [       LBA_W-1:0]                frag_lba;
  logic [       TAG_W-1:0]                frag_tag;
  logic                                   frag_cont;
  logic [  FRAG_LEN_W-1:0]                frag_len;

  // Write data and status
  logic                                   wr_tvalid;
  logic                                   wr_tready;
  logic [       AXI_W-1:0]                wr_tdata;
  logic                                   wr_tlast;
  logic [       TAG_W-1:0]                wr_tuser;
  logic                                   wst_valid;
  logic [       TAG_W-1:0]                wst_tag;
  logic [             2:0]                wst_code;

  // Read data
  logic                                   rd_tvalid;
  logic                                   rd_tready;
  logic [       AXI_W-1:0]                rd_tdata;
  logic                                   rd_tlast;
  logic [  RD_TUSER_W-1:0]                rd_tuser;

  // Registers
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic [  APB_ADDR_W-1:0]                paddr;
  logic [  APB_DATA_W-1:0]                pwdata;
  logic [APB_DATA_W/8-1:0]                pstrb;
  logic [             2:0]                pprot;
  logic [  APB_DATA_W-1:0]                prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;

endinterface
