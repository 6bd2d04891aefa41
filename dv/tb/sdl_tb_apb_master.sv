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
  longint unsigned idle_cycles = 0;  // cycles with PSEL low

  always @(negedge clk) begin
    bit completing;
    if (req.psel !== 1'b1) idle_cycles++;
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
  typedef struct {
    bit write;
    logic [11:0] address;
    logic [31:0] wdata;
    logic [3:0] strobe;
    bit expect_error;
  } transfer_t;

  bit job_pending = 0;
  transfer_t jobs[$];  // driven back to back, one idle cycle after the last
  transfer_t queued[$];  // collected by queue_write and queue_read for run_queue
  logic [31:0] done_rdata[$];  // read data of each transfer of the last batch
  int unsigned done_waits[$];  // wait states of each transfer of the last batch
  longint unsigned done_idle_cycles = 0;  // idle cycles inside the last batch

  // The setup phase is driven at the next clock edge, so a caller that starts an access
  // right after an edge gets its setup phase sampled at the following one. The setup phase
  // of the next transfer of a batch follows the last access cycle with PSEL held high.
  initial
    forever begin
      logic [31:0] batch_rdata[$];
      int unsigned batch_waits[$];
      wait (job_pending);
      batch_rdata.delete();
      batch_waits.delete();
      foreach (jobs[i]) begin
        int unsigned waited;
        logic [31:0] rdata;
        waited = 0;
        req.psel <= 1'b1;
        req.penable <= 1'b0;
        req.pwrite <= jobs[i].write;
        req.paddr <= jobs[i].address;
        req.pwdata <= jobs[i].write ? jobs[i].wdata : '0;
        req.pstrb <= jobs[i].write ? jobs[i].strobe : 4'h0;
        req.pprot <= pprot;
        @(posedge clk);
        req.penable <= 1'b1;
        forever begin
          @(posedge clk);
          if (rsp.pready === 1'b1) break;
          if (++waited == TIMEOUT_CYCLES) begin
            tb_error($sformatf("%s: no pready for %0d cycles at %03x", NAME, waited, jobs[i].address
                     ));
            break;
          end
        end
        rdata = rsp.prdata;
        batch_rdata.push_back(rdata);
        batch_waits.push_back(waited);
        last_wait_cycles = waited;
        last_rdata = rdata;
        if (rsp.pslverr !== jobs[i].expect_error) begin
          tb_error($sformatf(
                   "%s: pslverr %b at %03x, expected %b",
                   NAME,
                   rsp.pslverr,
                   jobs[i].address,
                   jobs[i].expect_error
                   ));
        end
        if (!jobs[i].write && $isunknown(rdata))
          tb_error($sformatf("%s: unknown read data at %03x", NAME, jobs[i].address));
      end
      req.psel <= 1'b0;
      req.penable <= 1'b0;
      done_rdata = batch_rdata;
      done_waits = batch_waits;
      jobs.delete();
      job_pending = 0;
    end

  task automatic access (input bit write, input logic [11:0] address, input logic [31:0] wdata,
                         input logic [3:0] strobe, output logic [31:0] rdata,
                         input bit expect_error);
    wait (!job_pending);
    jobs.push_back('{write, address, wdata, strobe, expect_error});
    job_pending = 1;
    wait (!job_pending);
    rdata = done_rdata[0];
  endtask

  // BACK-TO-BACK BATCHES
  function automatic void queue_write(input logic [11:0] address, input logic [31:0] data,
                                      input bit expect_error = 0, input logic [3:0] strobe = 4'hF);
    queued.push_back('{1'b1, address, data, strobe, expect_error});
  endfunction

  function automatic void queue_read(input logic [11:0] address, input bit expect_error = 0);
    queued.push_back('{1'b0, address, '0, 4'h0, expect_error});
  endfunction

  // Results are left in done_rdata and done_waits, one entry per queued transfer.
  task automatic run_queue();
    longint unsigned idle_before;
    wait (!job_pending);
    jobs = queued;
    queued.delete();
    idle_before = idle_cycles;
    job_pending = 1;
    wait (!job_pending);
    done_idle_cycles = idle_cycles - idle_before;
    @(posedge clk);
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
