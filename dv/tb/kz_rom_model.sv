// =============================================================================
// kz_rom_model.sv : behavioural ROM with its image and faults
// =============================================================================

module kz_rom_model
  import kz_pkg::*;
  import kz_ref_rom_pkg::*;
#(
    parameter kz_mem_cfg_t CFG   = KZ_PNR_CFG[9],
    parameter int unsigned INDEX = 9
) (
    input  logic                                                clk_i,
    input  logic                                                check_i,
    input  kz_mem_req_t                                         req_i,
    input  kz_mem_port_req_t [KZ_PORTS_MAX-1:1]                 port_req_i,
    input  kz_repair_t                                          repair_i,
    input  logic                                                no_access_i,
    output logic             [  KZ_TDATA_W-1:0]                 rdata_o,
    output logic             [KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] port_rdata_o,
    output int unsigned                                         write_count_o,
    output int unsigned                                         read_count_o,
    output int unsigned                                         error_count_o
);


  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int Depth   = 1 << CFG.depth_log2;
  localparam int Width   = int'(CFG.width);
  localparam int Latency = int'(CFG.read_latency);
  localparam int Reports = 10;
  // verilog_format: on

  typedef logic [KZ_TDATA_W-1:0] word_t;

  localparam word_t DataMask = (word_t'(1) << Width) - word_t'(1);

  // ---------------------------------------------------------------------------
  // Storage and counters
  // ---------------------------------------------------------------------------
  word_t       main_array[Depth];
  word_t       last_word;
  word_t       stage_data;
  bit          stage_valid;
  word_t       read_out;
  int unsigned reads;
  int unsigned errors;
  int unsigned reported;

  assign write_count_o = 0;
  assign read_count_o  = reads;
  assign error_count_o = errors;
  assign rdata_o       = read_out;
  assign port_rdata_o  = '0;

  function automatic void error(input string message);
    errors++;
    reported++;
    if (reported <= Reports) $display("%t ERROR rom %0d: %s", $realtime, INDEX, message);
  endfunction

  initial begin
    kz_rom_word_t words[$];
    string        message;
    reads       = 0;
    errors      = 0;
    reported    = 0;
    last_word   = '0;
    stage_data  = '0;
    stage_valid = 1'b0;
    read_out    = '0;
    foreach (main_array[i]) main_array[i] = '0;
    if (!kz_rom_load(kz_rom_image_path(INDEX), CFG, words, message)) begin
      error(message);
    end else begin
      foreach (words[i]) main_array[i] = word_t'(words[i]);
    end
  end

  // Backdoor write of one word, the counterpart of the SRAM model's
  function automatic void poke(input int index, input word_t value);
    main_array[index%Depth] = value & DataMask;
  endfunction

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------
  function automatic word_t content(input int unsigned addr);
    word_t value;
    value = main_array[addr%Depth];
    foreach (kz_rom_faults[INDEX][f]) begin
      if (kz_rom_faults[INDEX][f].kind == KZ_ROM_FAULT_BIT && kz_rom_faults[INDEX][f].addr == addr)
      begin
        value[kz_rom_faults[INDEX][f].bit_idx] = ~value[kz_rom_faults[INDEX][f].bit_idx];
      end
    end
    return value;
  endfunction

  // The first decoder fault of the address decides the word. A slow access
  // leaves the output as the read before it set it.
  function automatic word_t fetch(input int unsigned addr);
    word_t value;
    bit    decoded;
    value   = content(addr);
    decoded = 1'b0;
    foreach (kz_rom_faults[INDEX][f]) begin
      if (kz_rom_faults[INDEX][f].addr != addr) continue;
      case (kz_rom_faults[INDEX][f].kind)
        KZ_ROM_FAULT_SLOW: return last_word;
        KZ_ROM_FAULT_ALIAS:
        if (!decoded) begin
          value   = content(kz_rom_faults[INDEX][f].other);
          decoded = 1'b1;
        end
        KZ_ROM_FAULT_WIRED_OR:
        if (!decoded) begin
          value   = value | content(kz_rom_faults[INDEX][f].other);
          decoded = 1'b1;
        end
        KZ_ROM_FAULT_NO_WORD:
        if (!decoded) begin
          value   = '0;
          decoded = 1'b1;
        end
        default:           ;
      endcase
    end
    return value;
  endfunction

  function automatic word_t data_out(input word_t pins);
    word_t value;
    value = pins;
    foreach (kz_rom_faults[INDEX][f]) begin
      if (kz_rom_faults[INDEX][f].kind == KZ_ROM_FAULT_DATA_OUT) begin
        value[kz_rom_faults[INDEX][f].bit_idx] = kz_rom_faults[INDEX][f].value;
      end
    end
    return value & DataMask;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked access
  // ---------------------------------------------------------------------------
  // The pins that a ROM lacks are driven 0 in every mode, and the other
  // ports do not exist
  always @(posedge clk_i) begin
    bit    read_now;
    word_t value;
    read_now = 1'b0;
    value    = '0;

    if (check_i) begin
      if (req_i.we !== 1'b0 || req_i.wdata !== '0 || req_i.wmask !== '0 ||
          req_i.spare_row !== 1'b0 || req_i.raw !== 1'b0) begin
        error($sformatf(
              "we=%b wdata=0x%0h wmask=0x%0h spare_row=%b raw=%b, all must be 0",
              req_i.we,
              req_i.wdata,
              req_i.wmask,
              req_i.spare_row,
              req_i.raw
              ));
      end
      if (repair_i !== '0) error($sformatf("repair pins 0x%0h", repair_i));
      if (port_req_i !== '0) error($sformatf("pins of ports 1 to 3 0x%0h", port_req_i));
    end

    if (req_i.ce === 1'b1) begin
      if (no_access_i) begin
        error($sformatf("read of 0x%0h while no access is expected", req_i.addr));
      end
      if ($isunknown(req_i.addr)) begin
        error("unknown address with CE high");
      end else if (int'(req_i.addr) >= Depth) begin
        error($sformatf("address 0x%0h beyond %0d words", req_i.addr, Depth));
      end else begin
        value     = data_out(fetch(int'(req_i.addr)));
        last_word = value;
        read_now  = 1'b1;
        reads++;
      end
    end else if (req_i.ce !== 1'b0) begin
      error("CE unknown");
    end

    if (Latency == 1) begin
      if (read_now) read_out <= value;
    end else begin
      if (stage_valid) read_out <= stage_data;
      stage_valid <= read_now;
      if (read_now) stage_data <= value;
    end
  end

endmodule
