module ptg_axil_host
  import ptg_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  longint       cycle,
    output logic         awvalid,
    input  logic         awready,
    output logic [11:0]  awaddr,
    output logic [ 2:0]  awprot,
    output logic         wvalid,
    input  logic         wready,
    output logic [31:0]  wdata,
    output logic [ 3:0]  wstrb,
    input  logic         bvalid,
    output logic         bready,
    input  logic [ 1:0]  bresp,
    output logic         arvalid,
    input  logic         arready,
    output logic [11:0]  araddr,
    output logic [ 2:0]  arprot,
    input  logic         rvalid,
    output logic         rready,
    input  logic [31:0]  rdata,
    input  logic [ 1:0]  rresp
);

  localparam int Timeout = 200;

  ptg_host_port port;
  host_event_t events[$];
  host_event_t writes_open[$];
  host_event_t reads_open[$];
  ptg_host_request write_current;
  ptg_host_request read_current;
  longint write_since;
  longint read_since;
  longint accesses;

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    awprot = '0;
    arprot = '0;
    bready = 1'b1;
    rready = 1'b1;
  end

  // handshake log and protocol checks
  always @(posedge clk) begin
    if (!rst_n) begin
      writes_open.delete();
      reads_open.delete();
    end else begin
      if (awvalid && wvalid && (awready !== wready))
        ptg_log::error($sformatf("awready %b and wready %b differ in cycle %0d", awready, wready, cycle));
      if (bvalid && bready) begin
        if (writes_open.size() == 0) begin
          ptg_log::error($sformatf("bvalid in cycle %0d without an accepted write", cycle));
        end else begin
          automatic host_event_t e = writes_open.pop_front();
          if (cycle != e.accept + 1)
            ptg_log::error($sformatf("write accepted in cycle %0d answered in cycle %0d", e.accept, cycle));
          e.respond = cycle;
          e.response = bresp;
          events.push_back(e);
        end
      end
      if (rvalid && rready) begin
        if (reads_open.size() == 0) begin
          ptg_log::error($sformatf("rvalid in cycle %0d without an accepted read", cycle));
        end else begin
          automatic host_event_t e = reads_open.pop_front();
          if (cycle != e.accept + 1)
            ptg_log::error($sformatf("read accepted in cycle %0d answered in cycle %0d", e.accept, cycle));
          e.respond = cycle;
          e.data = rdata;
          e.response = rresp;
          events.push_back(e);
        end
      end
      if (awvalid && awready && wvalid && wready) begin
        host_event_t e;
        e.write = 1'b1;
        e.accept = cycle;
        e.address = awaddr;
        e.data = wdata;
        e.strobe = wstrb;
        writes_open.push_back(e);
      end
      if (arvalid && arready) begin
        host_event_t e;
        e.write = 1'b0;
        e.accept = cycle;
        e.address = araddr;
        reads_open.push_back(e);
      end
    end
  end

  // an access still open when reset is seen gets no response, and its valid is dropped
  function automatic void abort(ptg_host_request request);
    request.aborted = 1'b1;
    request.response = 2'b11;
    request.done = 1'b1;
  endfunction

  // write channel
  always @(posedge clk) begin
    if (!rst_n) begin
      if (write_current != null) abort(write_current);
      write_current = null;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
    end else if (write_current != null) begin
      if (awvalid && awready && wready) begin
        write_current.accept = cycle;
        awvalid <= 1'b0;
        wvalid <= 1'b0;
      end else if (!awvalid && bvalid) begin
        write_current.response = bresp;
        write_current.done = 1'b1;
        write_current = null;
        accesses++;
      end else if (cycle - write_since > Timeout) begin
        ptg_log::error($sformatf("write 0x%03h not completed within %0d cycles",
                                 write_current.address, Timeout));
        write_current.response = 2'b11;
        write_current.done = 1'b1;
        write_current = null;
        awvalid <= 1'b0;
        wvalid <= 1'b0;
      end
    end
    if (write_current == null && port != null && port.writes.size() > 0 &&
        cycle + 1 >= port.writes[0].start_cycle) begin
      write_current = port.writes.pop_front();
      write_since = cycle;
      awvalid <= 1'b1;
      wvalid <= 1'b1;
      awaddr <= write_current.address;
      wdata <= write_current.data;
      wstrb <= write_current.strobe;
      awprot <= 3'(cycle);
    end
  end

  // read channel
  always @(posedge clk) begin
    if (!rst_n) begin
      if (read_current != null) abort(read_current);
      read_current = null;
      arvalid <= 1'b0;
    end else if (read_current != null) begin
      if (arvalid && arready) begin
        read_current.accept = cycle;
        arvalid <= 1'b0;
      end else if (!arvalid && rvalid) begin
        read_current.data = rdata;
        read_current.response = rresp;
        read_current.done = 1'b1;
        read_current = null;
        accesses++;
      end else if (cycle - read_since > Timeout) begin
        ptg_log::error($sformatf("read 0x%03h not completed within %0d cycles",
                                 read_current.address, Timeout));
        read_current.response = 2'b11;
        read_current.done = 1'b1;
        read_current = null;
        arvalid <= 1'b0;
      end
    end
    if (read_current == null && port != null && port.reads.size() > 0 &&
        cycle + 1 >= port.reads[0].start_cycle) begin
      read_current = port.reads.pop_front();
      read_since = cycle;
      arvalid <= 1'b1;
      araddr <= read_current.address;
      arprot <= 3'(cycle);
    end
  end

endmodule
