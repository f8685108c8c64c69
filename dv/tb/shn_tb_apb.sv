// ============================================================================
// shn_tb_apb.sv : APB4 master tasks
// ============================================================================

module shn_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  initial begin
    psel    = 0;
    penable = 0;
    pwrite  = 0;
    paddr   = 0;
    pwdata  = 0;
    pstrb   = 0;
    pprot   = 0;
  end

  task automatic xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    @(posedge clk);
    psel    <= 1;
    penable <= 0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1;
    do @(posedge clk); while (!pready);
    rdata  = prdata;
    slverr = pslverr;
    psel    <= 0;
    penable <= 0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused_rdata;
    bit err;
    xfer(1, addr, data, strb, unused_rdata, err);
    if (err) shn_tb_pkg::fail($sformatf("APB write to %03h answered PSLVERR", addr));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    xfer(0, addr, 0, 4'h0, data, err);
    if (err) shn_tb_pkg::fail($sformatf("APB read of %03h answered PSLVERR", addr));
  endtask

  // Read whose setup phase is driven after delay rising edges, at once for
  // a delay of zero. waits counts the access-phase edges with PREADY low.
  task automatic read_at(input int unsigned delay, input logic [11:0] addr,
                         output logic [31:0] data, output int unsigned waits);
    repeat (delay) @(posedge clk);
    psel    <= 1;
    penable <= 0;
    pwrite  <= 0;
    paddr   <= addr;
    pwdata  <= 0;
    pstrb   <= 4'h0;
    @(posedge clk);
    penable <= 1;
    waits = 0;
    @(posedge clk);
    while (!pready) begin
      waits++;
      @(posedge clk);
    end
    data = prdata;
    if (pslverr) shn_tb_pkg::fail($sformatf("APB read of %03h answered PSLVERR", addr));
    psel    <= 0;
    penable <= 0;
  endtask

endmodule
