// =============================================================================
// fakeregfile_128x64.sv : simulation model of the 128 x 64 register-file macro
// =============================================================================

module fakeregfile_128x64 #(
    localparam int DEPTH = 128,
    localparam int WIDTH = 64,
    localparam int ADDR_WIDTH = 7
) (
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [     WIDTH-1:0] rdata_out,
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [     WIDTH-1:0] wdata_in,
    input  logic [     WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (wmask_in[b]) begin
          mem[waddr_in][b] <= wdata_in[b];
        end
      end
    end
  end

  // A read of the word written at the same edge returns the old word, and
  // the output holds between reads
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_ren_known :
  assert property (@(posedge rclk) !$isunknown($past(ren_in)) |-> !$isunknown(ren_in));

  a_wen_known :
  assert property (@(posedge wclk) !$isunknown($past(wen_in)) |-> !$isunknown(wen_in));

  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));

  a_waddr_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}));

endmodule
