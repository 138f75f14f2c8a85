// =============================================================================
// kz_slot_sram.sv : behavioural single-port SRAM with stuck-at faults
// =============================================================================

module kz_slot_sram
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[0]
) (
    input  logic                         clk_i,
    input  kz_mem_req_t                  req_i,
    output logic        [KZ_TDATA_W-1:0] rdata_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned WIDTH    = 32'(CFG.width);
  localparam int unsigned TEST_W   = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned COL_LOG2 = 32'(CFG.mux_log2);
  localparam int unsigned WORDS    = 1 << CFG.depth_log2;
  localparam int unsigned SPARES   = 32'(CFG.spare_rows) << COL_LOG2;
  localparam int unsigned LATENCY  = 32'(CFG.read_latency);
  // verilog_format: on

  logic        [KZ_TDATA_W-1:0] main_array [                  WORDS];
  logic        [KZ_TDATA_W-1:0] spare_array[SPARES > 0 ? SPARES : 1];
  logic        [KZ_TDATA_W-1:0] pipe       [                LATENCY];

  // Access count and stuck-at faults, read and set by the testbench
  int unsigned                  accesses;
  logic        [KZ_TDATA_W-1:0] stuck_one  [                  WORDS];
  logic        [KZ_TDATA_W-1:0] stuck_zero [                  WORDS];

  initial begin
    accesses = 0;
    foreach (main_array[a]) begin
      main_array[a] = '0;
      stuck_one[a]  = '0;
      stuck_zero[a] = '0;
    end
    foreach (spare_array[a]) spare_array[a] = '0;
    foreach (pipe[s]) pipe[s] = '0;
  end

  function automatic logic [KZ_TDATA_W-1:0] visible(input logic raw);
    return KZ_TDATA_W'((77'd1 << (raw ? TEST_W : WIDTH)) - 77'd1);
  endfunction

  always @(posedge clk_i) begin
    logic        [KZ_TDATA_W-1:0] word;
    logic        [KZ_TDATA_W-1:0] mask;
    int unsigned                  index;

    for (int unsigned s = LATENCY - 1; s > 0; s--) pipe[s] <= pipe[s-1];

    if (req_i.ce) begin
      accesses++;
      mask = visible(req_i.raw);
      if (req_i.spare_row) begin
        index = 32'(req_i.addr >> COL_LOG2) % 4 * (1 << COL_LOG2)
                + 32'(req_i.addr) % (1 << COL_LOG2);
        word = spare_array[index];
      end else begin
        index = 32'(req_i.addr) % WORDS;
        word  = main_array[index];
      end

      if (req_i.we) begin
        word = (word & ~(req_i.wmask & mask)) | (req_i.wdata & req_i.wmask & mask);
        if (req_i.spare_row) spare_array[index] = word;
        else main_array[index] = word;
      end else begin
        if (!req_i.spare_row) begin
          word = (word | stuck_one[index]) & ~stuck_zero[index];
        end
        pipe[0] <= word & mask;
      end
    end
  end

  assign rdata_o = pipe[LATENCY-1];

endmodule
