// =============================================================================
// arn_tb_bfm_pkg.sv : XGMII, AXI4-Lite and AXI4-Stream bus-functional models
// =============================================================================

package arn_tb_bfm_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;

  localparam logic [7:0] XGMII_IDLE      = 8'h07;
  localparam logic [7:0] XGMII_START     = 8'hFB;
  localparam logic [7:0] XGMII_TERMINATE = 8'hFD;
  localparam logic [7:0] XGMII_ERROR     = 8'hFE;
  localparam logic [7:0] PREAMBLE_BYTE   = 8'h55;
  localparam logic [7:0] SFD_BYTE        = 8'hD5;
  localparam int         MIN_GAP         = 9;
  localparam int         AVERAGE_GAP     = 12;
  localparam int         MAX_DEFICIT     = 3;

  // ---------------------------------------------------------------------------
  // Observed frame
  // ---------------------------------------------------------------------------
  class arn_observed;
    int            port;
    byte unsigned  data[$];                 // FCS included on XGMII, excluded on the CPU stream
    bit            fcs_ok;
    bit            coding_error;
    longint        start_ps;
    longint        first_byte_ps;
    longint        end_ps;
    longint        first_byte_cycle;
    cpu_out_user_t user;
  endclass

  // Receivers of BFM events
  virtual class arn_listener;
    pure virtual function void ingress_done(arn_frame item);
    pure virtual function void egress_frame(arn_observed item);
  endclass

  // ---------------------------------------------------------------------------
  // pcap file, nanosecond resolution
  // ---------------------------------------------------------------------------
  class arn_pcap_writer;
    int fd;

    function void put32(int unsigned value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    function void put16(int unsigned value);
      $fwrite(fd, "%c%c", value[7:0], value[15:8]);
    endfunction

    function new(string path);
      fd = $fopen(path, "wb");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      put32(32'hA1B2_3C4D);
      put16(2);
      put16(4);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    endfunction

    function void write(const ref byte unsigned data[$], input longint time_ps);
      longint ns;
      ns = time_ps / 1000;
      put32(int'(ns / 1_000_000_000));
      put32(int'(ns % 1_000_000_000));
      put32(data.size());
      put32(data.size());
      foreach (data[i]) $fwrite(fd, "%c", data[i]);
    endfunction

    function void close();
      $fclose(fd);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // XGMII driver
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [7:0] data;
    logic       control;
    byte        mark;                       // 1 start, 2 last byte
  } xgmii_char_t;

  class arn_xgmii_driver;
    int                     port;
    virtual arn_tb_xgmii_if vif;
    arn_listener            listener;
    arn_frame               pending[$];
    xgmii_char_t            chars[$];
    arn_frame               marked[$];
    longint                 appended;
    int                     gap_count;
    int                     deficit;
    bit                     enabled;

    function new(int port_index, virtual arn_tb_xgmii_if port_vif);
      port      = port_index;
      vif       = port_vif;
      gap_count = 1000;
      enabled   = 1;
    endfunction

    function void push_char(logic [7:0] data, logic control, byte mark = 0);
      xgmii_char_t value;
      value.data    = data;
      value.control = control;
      value.mark    = mark;
      chars.push_back(value);
      appended++;
      if (control && data == XGMII_IDLE && gap_count < 1000) gap_count++;
    endfunction

    // Idles up to the gap, then the deficit idle count picks lane 0 or 4
    function void append_frame(arn_frame item);
      byte unsigned wire_bytes[$];
      int           extra;
      int           remainder;
      bit           idle_link;

      idle_link = gap_count >= item.gap_bytes + 4;
      extra     = item.gap_bytes > gap_count ? item.gap_bytes - gap_count : 0;
      remainder = int'((appended + extra) % 4);
      if (idle_link) begin
        deficit = 0;
        while ((appended + extra) % 8 != item.start_lane % 8) extra++;
      end else if (remainder != 0) begin
        if (deficit + remainder <= MAX_DEFICIT && extra >= remainder) begin
          extra   -= remainder;
          deficit += remainder;
        end else begin
          extra  += 4 - remainder;
          deficit = deficit > 4 - remainder ? deficit - (4 - remainder) : 0;
        end
      end
      repeat (extra) push_char(XGMII_IDLE, 1'b1);

      wire_bytes = item.data;
      append_fcs(wire_bytes);
      if (item.error == STIM_BAD_FCS) wire_bytes[wire_bytes.size()-1] ^= 8'h01;

      push_char(XGMII_START, 1'b1, 1);
      repeat (6) push_char(PREAMBLE_BYTE, 1'b0);
      push_char(SFD_BYTE, 1'b0);
      foreach (wire_bytes[i]) begin
        if (item.error == STIM_ERROR_CHAR && i == item.error_offset) begin
          push_char(XGMII_ERROR, 1'b1, (i == wire_bytes.size() - 1) ? 2 : 0);
        end else begin
          push_char(wire_bytes[i], 1'b0, (i == wire_bytes.size() - 1) ? 2 : 0);
        end
      end
      push_char(XGMII_TERMINATE, 1'b1);
      gap_count = 1;
      marked.push_back(item);
    endfunction

    function void send(arn_frame item);
      pending.push_back(item);
    endfunction

    function bit idle();
      return pending.size() == 0 && marked.size() == 0;
    endfunction

    task run();
      vif.rxd = {8{XGMII_IDLE}};
      vif.rxc = 8'hFF;
      forever begin
        logic [63:0] data;
        logic [ 7:0] control;
        @(negedge vif.clk);
        while (chars.size() < 8) begin
          if (enabled && pending.size() > 0 && $time >= pending[0].ready_ps) begin
            append_frame(pending.pop_front());
          end else begin
            push_char(XGMII_IDLE, 1'b1);
          end
        end
        for (int lane = 0; lane < 8; lane++) begin
          xgmii_char_t value;
          value                = chars.pop_front();
          data[8*lane+:8]      = value.data;
          control[lane]        = value.control;
          if (value.mark == 1) marked[0].start_ps = $time;
          if (value.mark == 2) begin
            arn_frame item;
            item              = marked.pop_front();
            item.last_byte_ps = $time;
            item.sent         = 1;
            if (listener != null) listener.ingress_done(item);
          end
        end
        vif.rxd = data;
        vif.rxc = control;
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // XGMII monitor
  // ---------------------------------------------------------------------------
  class arn_xgmii_monitor;
    int                     port;
    bit                     receive_side;   // watch the driver instead of the switch
    virtual arn_tb_xgmii_if vif;
    virtual arn_tb_core_if  core_vif;
    arn_listener            listener;
    arn_pcap_writer         pcap;
    int                     errors;
    int                     frames;
    int                     state;          // 0 idle, 1 preamble, 2 data
    int                     preamble_count;
    int                     gap_count;
    int                     deficit;
    arn_observed            current;
    longint                 time_ps;
    longint                 bytes_seen;

    // Measurement window: first start to last end, with preamble and gap
    bit                     window_open;
    longint                 window_frames;
    longint                 window_bytes;
    longint                 window_first_ps;
    longint                 window_last_ps;
    longint                 window_first_bytes;
    longint                 window_last_bytes;
    longint                 window_max_bytes;

    function new(int port_index, bit receive, virtual arn_tb_xgmii_if port_vif,
                 virtual arn_tb_core_if core, string pcap_path);
      port         = port_index;
      receive_side = receive;
      vif          = port_vif;
      core_vif     = core;
      pcap         = new(pcap_path);
      gap_count    = -1;
    endfunction

    function void open_window();
      window_open   = 1;
      window_frames = 0;
      window_bytes  = 0;
    endfunction

    // Line share of the window, the last gap included
    function real window_share();
      real span_ps;
      if (window_frames == 0) return 0.0;
      span_ps = real'(window_last_ps - window_first_ps) + 800.0 * AVERAGE_GAP;
      return real'(window_bytes) * 800.0 / span_ps;
    endfunction

    // Line share of an egress window that started one stored frame late
    // and ends one stored frame late. Store and forward shifts the window by
    // the difference between the last and the first frame, so that
    // difference is taken out before the share is compared with the offer.
    function real forwarded_share();
      real span_ps;
      if (window_frames == 0) return 0.0;
      span_ps = real'(window_last_ps - window_first_ps) + 800.0 * AVERAGE_GAP
              - 800.0 * real'(window_last_bytes - window_first_bytes);
      if (span_ps <= 0.0) return 0.0;
      return real'(window_bytes) * 800.0 / span_ps;
    endfunction

    function void error(string text);
      errors++;
      $display("ERROR %0t xgmii %s %0d: %s", $time, receive_side ? "rx" : "tx", port, text);
    endfunction

    function void finish_frame(bit cut);
      current.end_ps       = time_ps;
      current.fcs_ok       = fcs_good(current.data);
      current.coding_error |= cut;
      pcap.write(current.data, current.start_ps);
      frames++;
      if (window_open) begin
        if (window_frames == 0) begin
          window_first_ps    = current.start_ps;
          window_first_bytes = current.data.size() + 8 + AVERAGE_GAP;
        end
        if (window_frames == 0 || current.data.size() + 8 + AVERAGE_GAP > window_max_bytes) begin
          window_max_bytes = current.data.size() + 8 + AVERAGE_GAP;
        end
        window_frames++;
        window_bytes      += current.data.size() + 8 + AVERAGE_GAP;
        window_last_ps     = time_ps;
        window_last_bytes  = current.data.size() + 8 + AVERAGE_GAP;
      end
      if (listener != null) listener.egress_frame(current);
      current = null;
    endfunction

    function void take(logic [7:0] data, logic control, int lane);
      case (state)
        0: begin
          if (control && data == XGMII_START) begin
            if (lane != 0 && lane != 4) error($sformatf("start in lane %0d", lane));
            if (gap_count >= 0) begin
              if (gap_count < MIN_GAP) error($sformatf("gap of %0d bytes", gap_count));
              deficit = deficit + AVERAGE_GAP - gap_count;
              if (deficit < 0) deficit = 0;
              if (deficit > MAX_DEFICIT) begin
                error($sformatf("idle deficit %0d after a gap of %0d", deficit, gap_count));
                deficit = 0;
              end
            end
            current                  = new();
            current.port             = port;
            current.start_ps         = time_ps;
            state                    = 1;
            preamble_count           = 0;
          end else if (control && data == XGMII_IDLE) begin
            if (gap_count >= 0 && gap_count < 1000) gap_count++;
          end else if (control && data == XGMII_ERROR) begin
            // error characters after a cut frame
            if (gap_count >= 0 && gap_count < 1000) gap_count++;
          end else begin
            error($sformatf("character %02h/%0d between frames", data, control));
          end
        end
        1: begin
          if (preamble_count < 6) begin
            if (control || data != PREAMBLE_BYTE) error("bad preamble");
            preamble_count++;
          end else begin
            if (control || data != SFD_BYTE) error("bad SFD");
            state = 2;
          end
        end
        default: begin
          if (!control) begin
            if (current.data.size() == 0) begin
              current.first_byte_ps    = time_ps;
              current.first_byte_cycle = core_vif.cycles;
            end
            current.data.push_back(data);
          end else if (data == XGMII_TERMINATE) begin
            finish_frame(0);
            state     = 0;
            gap_count = 1;
          end else if (data == XGMII_ERROR) begin
            current.coding_error = 1;
          end else begin
            finish_frame(1);
            state     = 0;
            gap_count = (data == XGMII_IDLE) ? 1 : -1;
          end
        end
      endcase
    endfunction

    task run();
      forever begin
        logic [63:0] data;
        logic [ 7:0] control;
        @(negedge vif.clk);
        time_ps = $time;
        if (receive_side) begin
          data    = vif.rxd;
          control = vif.rxc;
        end else begin
          data    = vif.txd;
          control = vif.txc;
        end
        if ($isunknown({data, control})) begin
          if (vif.rst_n === 1'b1 && core_vif.rst_n === 1'b1) error("unknown value on the bus");
          if (state == 2) finish_frame(1);
          state     = 0;
          gap_count = -1;
          continue;
        end
        for (int lane = 0; lane < 8; lane++) take(data[8*lane+:8], control[lane], lane);
        bytes_seen += 8;
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // AXI4-Lite master
  // ---------------------------------------------------------------------------
  class arn_axil_master;
    virtual arn_tb_axil_if vif;
    int                    max_delay = 3;
    int                    timeout_cycles = 300_000;

    function new(virtual arn_tb_axil_if bus_vif);
      vif = bus_vif;
    endfunction

    function void init();
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.bready  = 0;
      vif.arvalid = 0;
      vif.rready  = 0;
      vif.awprot  = 0;
      vif.arprot  = 0;
      vif.awaddr  = 0;
      vif.araddr  = 0;
      vif.wdata   = 0;
      vif.wstrb   = 0;
    endfunction

    task pause();
      repeat ($urandom_range(0, max_delay)) @(negedge vif.clk);
    endtask

    task wait_cycles(string what, ref int count);
      count++;
      if (count > timeout_cycles) $fatal(1, "AXI4-Lite %s not accepted in %0d cycles", what, count);
      @(negedge vif.clk);
    endtask

    task send_address(logic [23:0] address);
      int  count;
      bit  ready;
      pause();
      vif.awaddr  = address;
      vif.awprot  = 3'($urandom);
      vif.awvalid = 1;
      do begin
        ready = vif.awready;
        wait_cycles("write address", count);
      end while (!ready);
      vif.awvalid = 0;
    endtask

    task send_data(logic [31:0] data, logic [3:0] strobe);
      int count;
      bit ready;
      pause();
      vif.wdata  = data;
      vif.wstrb  = strobe;
      vif.wvalid = 1;
      do begin
        ready = vif.wready;
        wait_cycles("write data", count);
      end while (!ready);
      vif.wvalid = 0;
    endtask

    task write(logic [23:0] address, logic [31:0] data, output logic [1:0] response,
               input logic [3:0] strobe = 4'hF);
      int count;
      bit done;
      @(negedge vif.clk);
      fork
        send_address(address);
        send_data(data, strobe);
      join
      pause();
      vif.bready = 1;
      do begin
        done     = vif.bvalid;
        response = vif.bresp;
        wait_cycles("write response", count);
      end while (!done);
      vif.bready = 0;
    endtask

    // With immediate set, arvalid rises in the current cycle
    task read(logic [23:0] address, output logic [31:0] data, output logic [1:0] response,
              input bit immediate = 0);
      int count;
      bit ready;
      bit done;
      if (!immediate) begin
        @(negedge vif.clk);
        pause();
      end
      vif.araddr  = address;
      vif.arprot  = 3'($urandom);
      vif.arvalid = 1;
      do begin
        ready = vif.arready;
        wait_cycles("read address", count);
      end while (!ready);
      vif.arvalid = 0;
      pause();
      vif.rready = 1;
      count      = 0;
      do begin
        done     = vif.rvalid;
        data     = vif.rdata;
        response = vif.rresp;
        wait_cycles("read data", count);
      end while (!done);
      vif.rready = 0;
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // CPU stream master, to s_axis_cpu
  // ---------------------------------------------------------------------------
  class arn_cpu_master;
    virtual arn_tb_core_if vif;
    arn_listener           listener;
    arn_frame              pending[$];
    int                    gap_percent = 20;
    longint                beats;
    longint                stall_cycles;

    function new(virtual arn_tb_core_if core_vif);
      vif = core_vif;
    endfunction

    function void send(arn_frame item);
      pending.push_back(item);
    endfunction

    function bit idle();
      return pending.size() == 0;
    endfunction

    task run();
      vif.s_tvalid = 0;
      vif.s_tdata  = '0;
      vif.s_tkeep  = '0;
      vif.s_tlast  = 0;
      vif.s_tuser  = '0;
      forever begin
        arn_frame     item;
        cpu_in_user_t user;
        int           beat_count;
        @(negedge vif.clk);
        if (pending.size() == 0 || $time < pending[0].ready_ps) continue;
        item            = pending.pop_front();
        user            = '0;
        user.directed   = item.directed;
        user.port       = 4'(item.directed_port);
        user.tclass     = 3'(item.directed_class);
        user.ts_request = item.ts_request;
        user.tag        = 8'(item.ts_tag);
        beat_count      = (item.data.size() + 7) / 8;
        item.start_ps   = $time;
        for (int beat = 0; beat < beat_count; beat++) begin
          bit ready;
          while ($urandom_range(0, 99) < gap_percent) begin
            vif.s_tvalid = 0;
            @(negedge vif.clk);
          end
          for (int i = 0; i < 8; i++) begin
            int index;
            index = 8 * beat + i;
            vif.s_tdata[8*i+:8] = index < item.data.size() ? item.data[index] : 8'($urandom);
            vif.s_tkeep[i]      = index < item.data.size();
          end
          vif.s_tlast  = beat == beat_count - 1;
          // tuser is only sampled on the first beat
          vif.s_tuser  = beat == 0 ? user : cpu_in_user_t'($urandom);
          vif.s_tvalid = 1;
          do begin
            ready = vif.s_tready;
            @(negedge vif.clk);
            if (!ready) stall_cycles++;
          end while (!ready);
          beats++;
        end
        vif.s_tvalid      = 0;
        item.last_byte_ps = $time;
        item.sent         = 1;
        if (listener != null) listener.ingress_done(item);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // CPU stream slave, from m_axis_cpu
  // ---------------------------------------------------------------------------
  class arn_cpu_slave;
    virtual arn_tb_core_if vif;
    arn_listener           listener;
    int                    ready_percent = 100;
    int                    errors;
    arn_observed           current;
    longint                frames;

    function new(virtual arn_tb_core_if core_vif);
      vif = core_vif;
    endfunction

    function void error(string text);
      errors++;
      $display("ERROR %0t m_axis_cpu: %s", $time, text);
    endfunction

    task run();
      vif.m_tready = 0;
      forever begin
        @(negedge vif.clk);
        vif.m_tready = $urandom_range(0, 99) < ready_percent;
        if (!(vif.m_tvalid && vif.m_tready)) continue;
        if (current == null) begin
          current               = new();
          current.port          = CPU_PORT;
          current.start_ps      = $time;
          current.first_byte_ps = $time;
          current.user          = vif.m_tuser;
          current.fcs_ok        = 1;
        end else if (vif.m_tuser != current.user) begin
          error("tuser changed inside a frame");
        end
        if (!vif.m_tlast && vif.m_tkeep != 8'hFF) error($sformatf("tkeep %02h before tlast",
                                                                 vif.m_tkeep));
        for (int i = 0; i < 8; i++) begin
          if (vif.m_tkeep[i]) begin
            if (i > 0 && !vif.m_tkeep[i-1]) error("tkeep not contiguous");
            current.data.push_back(vif.m_tdata[8*i+:8]);
          end
        end
        if (vif.m_tlast) begin
          if (vif.m_tkeep == 8'h00) error("empty last beat");
          current.end_ps = $time;
          frames++;
          if (listener != null) listener.egress_frame(current);
          current = null;
        end
      end
    endtask
  endclass

endpackage
