// =============================================================================
// kz_op_monitor.sv : memory pin accesses against the reference model
// =============================================================================

module kz_op_monitor
  import kz_pkg::*;
  import kz_ref_pkg::*;
(
    input logic                                                 clk_i,
    input kz_mem_req_t      [KZ_NUM_MEMS-1:0]                   mem_req_i,
    input kz_mem_port_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1] mem_port_req_i
);

  initial kz_op_check.present = 1'b1;

  // The ports of one memory are taken in port order, as the model lists them
  always @(posedge clk_i) begin
    if (kz_op_check.armed) begin
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        string message;
        if (mem_req_i[mem].ce !== 1'b0) begin
          message = kz_op_check.observe(mem, mem_req_i[mem]);
          if (message != "") tb_top.error(message);
        end
        for (int unsigned port = 1; port < KZ_PORTS_MAX; port++) begin
          if (mem_port_req_i[mem][port].ce !== 1'b0) begin
            message =
                kz_op_check.observe_extra(mem, port, mem_port_req_i[mem][port], mem_req_i[mem].raw);
            if (message != "") tb_top.error(message);
          end
        end
      end
    end
  end

endmodule
