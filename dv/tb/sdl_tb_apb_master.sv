// APB4 master with read and write tasks.
module sdl_tb_apb_master #(
    parameter type apb_req_t = sdl_pkg::sdl_apb_req_t,
    parameter type apb_rsp_t = sdl_pkg::sdl_apb_rsp_t,
    parameter string NAME = "apb",
    parameter int unsigned TIMEOUT_CYCLES = 1000
) (
    input logic clk,
    output apb_req_t req,
    input apb_rsp_t rsp
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  int unsigned last_wait_cycles = 0;  // wait states of the last access
  logic [31:0] last_rdata = '0;
  logic [2:0] pprot = '0;  // protection type driven with every transfer

  initial req = '0;

  // RESPONSE RULES
  // PRDATA is zero in every cycle but the last access cycle of a read, and PSLVERR is low
  // in every cycle but the last access cycle of a transfer. Both are sampled at the falling
  // edge, where the request and the response of the cycle are settled.
  int unsigned rule_faults = 0;

  always @(negedge clk) begin
    bit completing;
    completing = req.psel && req.penable && rsp.pready === 1'b1;
    if (!(completing && !req.pwrite) && rsp.prdata !== '0) begin
      if (++rule_faults <= 10) begin
        tb_error($sformatf(
                 "%s: prdata %h outside the completion of a read (psel %b penable %b pwrite %b pready %b)",
                 NAME,
                 rsp.prdata,
                 req.psel,
                 req.penable,
                 req.pwrite,
                 rsp.pready
                 ));
      end
    end
    if (!completing && rsp.pslverr !== 1'b0) begin
      if (++rule_faults <= 10) begin
        tb_error($sformatf(
                 "%s: pslverr %b outside the completion of a transfer (psel %b penable %b pready %b)",
                 NAME,
                 rsp.pslverr,
                 req.psel,
                 req.penable,
                 rsp.pready
                 ));
      end
    end
  end

  // TRANSFERS
  // One process drives every transfer, and access() hands it the request and waits in the
  // same time step. Verilator keeps a set flag for each nonblocking assignment of each
  // inlined copy of a task and tests all of them in every evaluation, which took over 40 %
  // of the top-level run time while every call site drove req itself.
  bit job_pending = 0;
  bit job_write;
  logic [11:0] job_address;
  logic [31:0] job_wdata;
  logic [3:0] job_strobe;
  logic [31:0] job_rdata;
  bit job_expect_error;

  // The setup phase is driven at the next clock edge, so a caller that starts an access
  // right after an edge gets its setup phase sampled at the following one.
  initial
    forever begin
      int unsigned waited;
      wait (job_pending);
      waited = 0;
      req.psel <= 1'b1;
      req.penable <= 1'b0;
      req.pwrite <= job_write;
      req.paddr <= job_address;
      req.pwdata <= job_write ? job_wdata : '0;
      req.pstrb <= job_write ? job_strobe : 4'h0;
      req.pprot <= pprot;
      @(posedge clk);
      req.penable <= 1'b1;
      forever begin
        @(posedge clk);
        if (rsp.pready === 1'b1) break;
        if (++waited == TIMEOUT_CYCLES) begin
          tb_error($sformatf("%s: no pready for %0d cycles at %03x", NAME, waited, job_address));
          break;
        end
      end
      job_rdata = rsp.prdata;
      last_wait_cycles = waited;
      last_rdata = job_rdata;
      if (rsp.pslverr !== job_expect_error) begin
        tb_error($sformatf(
                 "%s: pslverr %b at %03x, expected %b",
                 NAME,
                 rsp.pslverr,
                 job_address,
                 job_expect_error
                 ));
      end
      if (!job_write && $isunknown(job_rdata))
        tb_error($sformatf("%s: unknown read data at %03x", NAME, job_address));
      req.psel <= 1'b0;
      req.penable <= 1'b0;
      job_pending = 0;
    end

  task automatic access (input bit write, input logic [11:0] address, input logic [31:0] wdata,
                         input logic [3:0] strobe, output logic [31:0] rdata,
                         input bit expect_error);
    wait (!job_pending);
    job_write = write;
    job_address = address;
    job_wdata = wdata;
    job_strobe = strobe;
    job_expect_error = expect_error;
    job_pending = 1;
    wait (!job_pending);
    rdata = job_rdata;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input bit expect_error = 0, input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    access (1'b1, address, data, strobe, unused, expect_error);
    @(posedge clk);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data,
                      input bit expect_error = 0);
    access (1'b0, address, '0, 4'h0, data, expect_error);
    @(posedge clk);
  endtask

endmodule
