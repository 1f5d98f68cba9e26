// The including module declares clk, csr_req, csr_rsp and errors.

// held until the ack, as the front end does
task automatic csr(input bit write, input int address, input int unsigned wdata,
                   output int unsigned rdata, output bit error);
  @(negedge clk);
  csr_req = '{valid: 1'b1, write: write, addr: CSR_ADDR_W'(address), wdata: wdata};
  forever begin
    @(posedge clk);
    if (csr_rsp.ack) break;
  end
  rdata = csr_rsp.rdata;
  error = csr_rsp.error;
  @(negedge clk);
  csr_req = '0;
endtask

task automatic write_reg(input int address, input int unsigned value,
                         input bit expect_error = 1'b0, input string what = "register write");
  int unsigned rdata;
  bit error;
  csr(1'b1, address, value, rdata, error);
  if (error != expect_error) begin
    $error("%s: write of %h to %h answered error %0d, expected %0d", what, value, address, error,
           expect_error);
    errors++;
  end
endtask

task automatic read_reg(input int address, output int unsigned value, input bit expect_error,
                        input string what);
  bit error;
  csr(1'b0, address, 0, value, error);
  if (error != expect_error) begin
    $error("%s: read of %h answered error %0d, expected %0d", what, address, error, expect_error);
    errors++;
  end
endtask

task automatic expect_reg(input int address, input int unsigned expected, input string what);
  int unsigned value;
  read_reg(address, value, 1'b0, what);
  if (value !== expected) begin
    $error("%s: register %h reads %h, expected %h", what, address, value, expected);
    errors++;
  end
endtask
