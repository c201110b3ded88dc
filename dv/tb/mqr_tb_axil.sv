module mqr_tb_axil #(
    parameter int ADDR_W = 12
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [ADDR_W-1:0] awaddr,
    output logic [       2:0] awprot,
    output logic              awvalid,
    input  logic              awready,
    output logic [      31:0] wdata,
    output logic [       3:0] wstrb,
    output logic              wvalid,
    input  logic              wready,
    input  logic [       1:0] bresp,
    input  logic              bvalid,
    output logic              bready,
    output logic [ADDR_W-1:0] araddr,
    output logic [       2:0] arprot,
    output logic              arvalid,
    input  logic              arready,
    input  logic [      31:0] rdata,
    input  logic [       1:0] rresp,
    input  logic              rvalid,
    output logic              rready,
    input  logic              bus_bready,
    input  logic              bus_rready
);
  semaphore write_lock = new(1);
  semaphore read_lock = new(1);
  int errors;
  int max_wait = 2000;

  initial begin
    awaddr = '0;
    awprot = '0;
    awvalid = 0;
    wdata = '0;
    wstrb = '0;
    wvalid = 0;
    bready = 0;
    araddr = '0;
    arprot = '0;
    arvalid = 0;
    rready = 0;
  end

  // response channels hold until accepted
  logic [1:0] bresp_held;
  logic [31:0] rdata_held;
  logic [1:0] rresp_held;
  logic b_pending, r_pending;
  logic reset_sampled = 1;
  always @(posedge clk) begin
    reset_sampled <= rst_n;
    if (!rst_n) begin
      b_pending <= 0;
      r_pending <= 0;
      if ((bvalid !== 1'b0 || rvalid !== 1'b0) && !reset_sampled) begin
        $error("axil: response valid in reset");
        errors++;
      end
    end else begin
      if (b_pending && !bvalid) begin
        $error("axil: bvalid dropped before bready");
        errors++;
      end
      if (b_pending && bvalid && bresp != bresp_held) begin
        $error("axil: bresp changed while waiting");
        errors++;
      end
      if (r_pending && !rvalid) begin
        $error("axil: rvalid dropped before rready");
        errors++;
      end
      if (r_pending && rvalid && (rdata != rdata_held || rresp != rresp_held)) begin
        $error("axil: rdata changed while waiting");
        errors++;
      end
      b_pending <= bvalid && !bus_bready;
      bresp_held <= bresp;
      r_pending <= rvalid && !bus_rready;
      rdata_held <= rdata;
      rresp_held <= rresp;
    end
  end

  // the write in progress, copied once the lock is held; the branches below
  // read these rather than the arguments, because Verilator 5.052 shares the
  // arguments that a fork reads between concurrent calls of the task
  logic [ADDR_W-1:0] held_address;
  logic [31:0] held_data;
  logic [3:0] held_strobe;
  int held_address_delay;
  int held_data_delay;

  task automatic write(input int address, input int data, output int resp, input logic [3:0] strobe = 4'hF);
    int waited;
    int address_delay = $urandom_range(2);
    int data_delay = $urandom_range(2);
    write_lock.get();
    held_address = address[ADDR_W-1:0];
    held_data = data;
    held_strobe = strobe;
    held_address_delay = address_delay;
    held_data_delay = data_delay;
    @(posedge clk);

    // address and data in either order; a hang is left to the cycle watchdog
    fork
      begin
        repeat (held_address_delay) @(posedge clk);
        awaddr <= held_address;
        awvalid <= 1;
        do @(posedge clk); while (!awready);
        awvalid <= 0;
      end
      begin
        repeat (held_data_delay) @(posedge clk);
        wdata <= held_data;
        wstrb <= held_strobe;
        wvalid <= 1;
        do @(posedge clk); while (!wready);
        wvalid <= 0;
      end
    join

    repeat ($urandom_range(2)) @(posedge clk);
    bready <= 1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > max_wait) begin
        $error("axil: no write response from 0x%03x", address);
        errors++;
        bready <= 0;
        resp = -1;
        write_lock.put();
        return;
      end
    end while (!bvalid);
    resp = bresp;
    bready <= 0;
    write_lock.put();
  endtask

  task automatic read(input int address, output int data, output int resp);
    int waited = 0;
    read_lock.get();
    @(posedge clk);
    araddr <= address[ADDR_W-1:0];
    arvalid <= 1;
    do begin
      @(posedge clk);
      if (++waited > max_wait) begin
        $error("axil: read of 0x%03x not accepted", address);
        errors++;
        arvalid <= 0;
        resp = -1;
        data = 0;
        read_lock.put();
        return;
      end
    end while (!arready);
    arvalid <= 0;
    repeat ($urandom_range(2)) @(posedge clk);
    rready <= 1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > max_wait) begin
        $error("axil: no read data from 0x%03x", address);
        errors++;
        rready <= 0;
        resp = -1;
        data = 0;
        read_lock.put();
        return;
      end
    end while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 0;
    read_lock.put();
  endtask

endmodule
