// APB4 master of the bench, included in tb_top

int apb_wait_bound = 16;
int unsigned apb_transfers;
int unsigned apb_waits_max;
int unsigned apb_waits_min = 1000;
int unsigned apb_abandoned;
bit apb_busy;

// One transfer. A reset before pready abandons it unanswered, and the bus is
// left idle. PPROT carries a random value because the block ignores it.
task automatic apb_transfer(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strobe,
                            output bit [31:0] rdata, output bit error, output bit answered);
  int waits;
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  rdata = '0;
  error = 1'b0;
  answered = 1'b0;

  // Setup phase
  @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= addr;
  pwdata <= write ? data : {$urandom};
  pstrb <= write ? strobe : 4'h0;
  pprot <= 3'($urandom_range(7));

  // Access phase, held through wait states
  @(posedge clk);
  penable <= 1'b1;
  waits = 0;
  forever begin
    @(posedge clk);
    if (rst_n !== 1'b1) begin
      apb_abandoned++;
      break;
    end
    if (pready === 1'b1) begin
      answered = 1'b1;
      break;
    end
    if (pready !== 1'b0) fail($sformatf("pready_o is %b in a transfer to %h", pready, addr));
    waits++;
    if (waits > apb_wait_bound) begin
      fail($sformatf("APB %s of %h not answered after %0d wait states", write ? "write" : "read",
                     addr, apb_wait_bound));
      break;
    end
  end

  if (answered) begin
    apb_transfers++;
    if (waits > apb_waits_max) apb_waits_max = waits;
    if (waits < apb_waits_min) apb_waits_min = waits;
    if ($isunknown(pslverr)) fail($sformatf("pslverr_o unknown in a transfer to %h", addr));
    error = pslverr === 1'b1;
    if (!write && !error && $isunknown(prdata)) begin
      fail($sformatf("prdata_o %h has unknown bits for a read of %h", prdata, addr));
    end
    rdata = prdata;
  end
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
  pstrb <= 4'h0;
  apb_busy = 1'b0;
endtask

task automatic apb_read(bit [11:0] addr, output bit [31:0] rdata, output bit error);
  bit answered;
  apb_transfer(1'b0, addr, '0, 4'h0, rdata, error, answered);
  if (!answered) error = 1'b1;
endtask

task automatic apb_write(bit [11:0] addr, bit [31:0] data, output bit error,
                         input bit [3:0] strobe = 4'hf);
  bit [31:0] unused;
  bit answered;
  apb_transfer(1'b1, addr, data, strobe, unused, error, answered);
  if (!answered) error = 1'b1;
endtask

// Register access that the test needs to succeed
task automatic reg_read(bit [11:0] addr, output bit [31:0] rdata, input string what = "");
  bit error;
  apb_read(addr, rdata, error);
  if (error) fail($sformatf("APB read of %h%s ended with an error", addr, what == "" ? "" : {" (", what, ")"}));
endtask

task automatic reg_write(bit [11:0] addr, bit [31:0] data, input string what = "");
  bit error;
  apb_write(addr, data, error);
  if (error) fail($sformatf("APB write of %h to %h%s ended with an error", data, addr, what == "" ? "" : {" (", what, ")"}));
endtask
