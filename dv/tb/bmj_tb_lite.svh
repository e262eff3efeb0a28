// AXI4-Lite manager for register accesses, one access at a time in request order

class bmj_lite_req;
  bit write;
  int unsigned addr;
  int unsigned data;
  bit done;
  int unsigned rdata;
  int qp = -1;
  int purpose;
  longint issued;
endclass

localparam int LITE_PLAIN = 0;
localparam int LITE_SQ_TAIL = 1;
localparam int LITE_CQ_HEAD = 2;
localparam int LITE_SQ_HEAD = 3;
localparam int LITE_IRQ_ARM = 4;

typedef class bmj_env;

class bmj_lite;
  virtual bmj_lite_if vif;
  bmj_env env;
  bmj_lite_req q[$];
  bmj_lite_req cur;
  bit aw_done;
  bit w_done;
  bit a_sent;
  int timeout = 5000;
  longint started;

  function void reset_bus();
    q.delete();
    cur = null;
    vif.awvalid <= 0;
    vif.wvalid <= 0;
    vif.arvalid <= 0;
    vif.bready <= 0;
    vif.rready <= 0;
  endfunction

  function bmj_lite_req push(bit write, int unsigned addr, int unsigned data = 0, int qp = -1, int purpose = 0);
    bmj_lite_req r = new();
    r.write = write;
    r.addr = addr;
    r.data = data;
    r.qp = qp;
    r.purpose = purpose;
    q.push_back(r);
    return r;
  endfunction

  task write(int unsigned addr, int unsigned data);
    bmj_lite_req r = push(1, addr, data);
    while (!r.done) @(posedge vif.clk);
  endtask

  task read(int unsigned addr, output int unsigned data);
    bmj_lite_req r = push(0, addr);
    while (!r.done) @(posedge vif.clk);
    data = r.rdata;
  endtask

  // drive_ok is clear while reset is asserted for the coming cycle. A response may still show in the cycles when the
  // block enters reset, after the access it answers was dropped, so in_reset turns off the check for stray responses.
  function void tick(bit drive_ok, bit in_reset = 0);
    if (!in_reset && vif.bvalid && (cur == null || !cur.write)) tb_fail("register write response with no write outstanding");
    if (!in_reset && vif.rvalid && (cur == null || cur.write)) tb_fail("register read data with no read outstanding");
    if (cur != null) begin
      if (cur.write) begin
        if (vif.awvalid && vif.awready) aw_done = 1;
        if (vif.wvalid && vif.wready) w_done = 1;
        if (vif.bvalid && vif.bready) begin
          if (!(aw_done && w_done)) tb_fail("register write response before its address and data");
          if (vif.bresp != 0) tb_fail($sformatf("register write to 0x%04x answered %0d", cur.addr, vif.bresp));
          finish();
        end
      end else begin
        if (vif.arvalid && vif.arready) aw_done = 1;
        if (vif.rvalid && vif.rready) begin
          if (!aw_done) tb_fail("register read data before its address");
          if (vif.rresp != 0) tb_fail($sformatf("register read of 0x%04x answered %0d", cur.addr, vif.rresp));
          cur.rdata = vif.rdata;
          finish();
        end
      end
      if (cur != null && cycle - started > timeout)
        tb_fail($sformatf("register %s of 0x%04x not answered in %0d cycles", cur.write ? "write" : "read",
                          cur.addr, timeout));
    end
    if (cur == null && q.size() > 0 && drive_ok) begin
      cur = q.pop_front();
      aw_done = 0;
      w_done = 0;
      started = cycle;
      cur.issued = cycle;
    end
    if (!drive_ok) begin
      vif.awvalid <= 0;
      vif.wvalid <= 0;
      vif.arvalid <= 0;
      vif.bready <= 0;
      vif.rready <= 0;
      return;
    end
    vif.awvalid <= cur != null && cur.write && !aw_done;
    vif.wvalid <= cur != null && cur.write && !w_done;
    vif.arvalid <= cur != null && !cur.write && !aw_done;
    vif.bready <= 1;
    vif.rready <= 1;
    if (cur != null) begin
      vif.awaddr <= 16'(cur.addr);
      vif.araddr <= 16'(cur.addr);
      vif.wdata <= cur.data;
      vif.wstrb <= 4'hF;
    end
  endfunction

  function void finish();
    cur.done = 1;
    env.lite_done(cur);
    cur = null;
  endfunction
endclass
