// =============================================================================
// kz_slot_mp_sram.sv : behavioural multi-port SRAM with per-port faults
// =============================================================================

module kz_slot_mp_sram
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[0]
) (
    input  logic                                           clk_i,
    input  logic                                           driven_i,
    input  kz_mem_req_t [KZ_PORTS_MAX-1:0]                 req_i,
    output logic        [KZ_PORTS_MAX-1:0][KZ_TDATA_W-1:0] rdata_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned WIDTH    = 32'(CFG.width);
  localparam int unsigned TEST_W   = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned COL_LOG2 = 32'(CFG.mux_log2);
  localparam int unsigned WORDS    = 1 << CFG.depth_log2;
  localparam int unsigned SPARES   = 32'(CFG.spare_rows) << COL_LOG2;
  localparam int unsigned LATENCY  = 32'(CFG.read_latency);
  localparam int unsigned PORTS    = 32'(CFG.rw_ports) + 32'(CFG.w_ports) + 32'(CFG.r_ports);
  // verilog_format: on

  logic        [KZ_TDATA_W-1:0] main_array [                  WORDS];
  logic        [KZ_TDATA_W-1:0] spare_array[SPARES > 0 ? SPARES : 1];
  logic        [KZ_TDATA_W-1:0] pipe       [   KZ_PORTS_MAX][LATENCY];

  // Counts and faults, read and set by the testbench. A clash is a write on
  // one port and another access to the same word in one cycle while the
  // slot drives the pins.
  int unsigned                  accesses   [   KZ_PORTS_MAX];
  int unsigned                  clashes;
  logic        [KZ_TDATA_W-1:0] stuck_one  [                  WORDS];
  logic        [KZ_TDATA_W-1:0] stuck_zero [                  WORDS];
  logic        [KZ_TDATA_W-1:0] port_stuck [   KZ_PORTS_MAX];

  initial begin
    clashes = 0;
    foreach (accesses[p]) accesses[p] = 0;
    foreach (port_stuck[p]) port_stuck[p] = '0;
    foreach (main_array[a]) begin
      main_array[a] = '0;
      stuck_one[a]  = '0;
      stuck_zero[a] = '0;
    end
    foreach (spare_array[a]) spare_array[a] = '0;
    foreach (pipe[p, s]) pipe[p][s] = '0;
  end

  function automatic logic [KZ_TDATA_W-1:0] visible(input logic raw);
    return KZ_TDATA_W'((77'd1 << (raw ? TEST_W : WIDTH)) - 77'd1);
  endfunction

  function automatic int unsigned word_index(input kz_mem_req_t req);
    if (req.spare_row) begin
      return WORDS + 32'(req.addr >> COL_LOG2) % 4 * (1 << COL_LOG2)
             + 32'(req.addr) % (1 << COL_LOG2);
    end
    return 32'(req.addr) % WORDS;
  endfunction

  // Reads sample the array before the writes of the same edge
  always @(posedge clk_i) begin
    logic [KZ_TDATA_W-1:0] word;
    logic [KZ_TDATA_W-1:0] mask;
    int unsigned           index;

    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned s = LATENCY - 1; s > 0; s--) pipe[p][s] <= pipe[p][s-1];
    end

    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned q = 0; q < PORTS; q++) begin
        if (driven_i && p != q && req_i[p].ce && req_i[p].we && req_i[q].ce && word_index(
                req_i[p]
            ) == word_index(
                req_i[q]
            )) begin
          clashes++;
        end
      end
    end

    for (int unsigned p = 0; p < PORTS; p++) begin
      if (req_i[p].ce && !req_i[p].we) begin
        accesses[p]++;
        mask  = visible(req_i[0].raw);
        index = word_index(req_i[p]);
        if (index >= WORDS) begin
          word = spare_array[index-WORDS];
        end else begin
          word = (main_array[index] | stuck_one[index]) & ~stuck_zero[index];
        end
        pipe[p][0] <= (word | port_stuck[p]) & mask;
      end
    end

    for (int unsigned p = 0; p < PORTS; p++) begin
      if (req_i[p].ce && req_i[p].we) begin
        accesses[p]++;
        mask  = visible(req_i[0].raw);
        index = word_index(req_i[p]);
        if (index >= WORDS) begin
          word = spare_array[index-WORDS];
        end else begin
          word = main_array[index];
        end
        word = (word & ~(req_i[p].wmask & mask)) | (req_i[p].wdata & req_i[p].wmask & mask);
        if (index >= WORDS) spare_array[index-WORDS] = word;
        else main_array[index] = word;
      end
    end
  end

  always_comb begin
    rdata_o = '0;
    for (int unsigned p = 0; p < PORTS; p++) rdata_o[p] = pipe[p][LATENCY-1];
  end

endmodule
