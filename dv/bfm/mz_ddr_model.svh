// DDR controller model

class mz_ddr_burst;
  logic            [3:0] id;
  longint unsigned       addr;
  int                    beats;
  int                    size_log2;
  longint                due_cycle;
  bit                    error;
  int                    beats_written;
  // Cycles of the request and of its response (B) or last read beat
  longint                request_cycle;
  longint                done_cycle;
endclass

class mz_ddr_model;
  virtual mz_tb_axi_ddr_if vif;

  byte unsigned memory[longint unsigned];

  // Read latency range in cycles, equal bounds fix it
  int read_latency_min;
  int read_latency_max;
  int write_latency_min;
  int write_latency_max;
  // Percent of cycles without read data inside a burst
  int read_gap_percent;
  // Cycles from one offered read beat to the next; 2 gives half rate
  int read_beat_period;
  // Percent of cycles with a request or write channel held
  int ready_stall_percent;
  // Hold every write channel while set
  bit write_stall;
  int max_outstanding;
  // Latencies and stalls come from the test's seed
  mz_prng prng;

  // Error responses on demand
  int write_errors_pending;
  int read_errors_pending;
  longint unsigned error_addr_lo;
  longint unsigned error_addr_hi;
  bit error_range_on;

  // Optional per-burst latency list, taken in order before the random range
  int read_latency_script[$];
  // Longest read latency given so far
  int longest_read_latency;

  mz_ddr_burst write_addr_queue[$];
  mz_ddr_burst write_resp_queue[$];
  mz_ddr_burst read_queue[$];
  // Every request taken, in order, with its completion cycle once it has one
  mz_ddr_burst write_log[$];
  mz_ddr_burst read_log[$];

  int reads_accepted;
  int writes_accepted;
  int read_bursts_done;
  int write_bursts_done;
  int errors_sent;
  int hazard_errors;
  bit verbose;

  function new(virtual mz_tb_axi_ddr_if vif);
    this.vif = vif;
    read_latency_min = 100;
    read_latency_max = 160;
    longest_read_latency = 0;
    write_latency_min = 10;
    write_latency_max = 30;
    read_gap_percent = 10;
    read_beat_period = 1;
    ready_stall_percent = 0;
    write_stall = 1'b0;
    max_outstanding = 16;
    prng = new(2);
    write_errors_pending = 0;
    read_errors_pending = 0;
    error_range_on = 1'b0;
    reads_accepted = 0;
    writes_accepted = 0;
    read_bursts_done = 0;
    write_bursts_done = 0;
    errors_sent = 0;
    hazard_errors = 0;
    verbose = 1'b0;
  endfunction

  function void set_read_latency(int min_cycles, int max_cycles);
    read_latency_min = min_cycles;
    read_latency_max = max_cycles;
  endfunction

  function bit in_error_range(longint unsigned addr, int bytes);
    return error_range_on && addr < error_addr_hi && addr + bytes > error_addr_lo;
  endfunction

  // Writes not yet answered overlap this read. The first and last beat of a read may
  // hold bytes of a neighbouring segment whose write is still open, so only the beats
  // in between count; a stale byte there would also show in the resend comparison.
  function bit overlaps_pending_write(longint unsigned addr, int bytes);
    mz_ddr_burst pending[$];
    longint unsigned inner_lo = addr + 16;
    longint unsigned inner_hi = addr + longint'(bytes) - 16;
    if (bytes <= 32) return 1'b0;
    pending = {write_addr_queue, write_resp_queue};
    foreach (pending[i]) begin
      longint unsigned lo = pending[i].addr;
      longint unsigned hi = lo + (longint'(pending[i].beats) << pending[i].size_log2);
      if (inner_lo < hi && inner_hi > lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void reset_state();
    write_addr_queue.delete();
    write_resp_queue.delete();
    read_queue.delete();
    write_log.delete();
    read_log.delete();
  endfunction

  // Requests of an address range still open at a cycle, or completed after it
  function int open_at(bit reads, longint unsigned lo, longint unsigned hi, longint cycle);
    mz_ddr_burst bursts[$] = reads ? read_log : write_log;
    int count = 0;
    foreach (bursts[i]) begin
      if (bursts[i].addr < lo || bursts[i].addr >= hi) continue;
      if (bursts[i].request_cycle > cycle) continue;
      if (bursts[i].done_cycle < 0 || bursts[i].done_cycle >= cycle) count++;
    end
    return count;
  endfunction

  function void drive_idle();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
  endfunction

  function bit stall();
    return prng.chance(ready_stall_percent);
  endfunction

  task run();
    int read_beat;
    bit b_busy;
    bit r_busy;
    longint read_offer_cycle = -1;
    drive_idle();
    read_beat = 0;
    b_busy = 1'b0;
    r_busy = 1'b0;
    forever begin
      longint cycle;
      @(posedge vif.clk);
      cycle = mz_now();
      if (vif.rst) begin
        reset_state();
        drive_idle();
        read_beat = 0;
        b_busy = 1'b0;
        r_busy = 1'b0;
        continue;
      end

      // Take a write address
      if (vif.awvalid && vif.awready) begin
        mz_ddr_burst burst = new();
        burst.id = vif.awid;
        burst.addr = vif.awaddr;
        burst.beats = int'(vif.awlen) + 1;
        burst.size_log2 = int'(vif.awsize);
        burst.beats_written = 0;
        burst.error = 1'b0;
        burst.request_cycle = cycle;
        burst.done_cycle = -1;
        write_log.push_back(burst);
        if (vif.awburst != 2'b01) $error("DDR write burst type %0d is not INCR", vif.awburst);
        if (vif.awsize != 3'd4) $error("DDR write size %0d is not 16 bytes", vif.awsize);
        if ((vif.awaddr & 40'hfff) + (burst.beats << burst.size_log2) > 40'h1000)
          $error("DDR write burst at 0x%010x crosses a 4 KiB boundary", vif.awaddr);
        write_addr_queue.push_back(burst);
        writes_accepted++;
      end

      // Take write data
      if (vif.wvalid && vif.wready) begin
        if (write_addr_queue.size() == 0) begin
          $error("DDR write data before its address");
        end else begin
          mz_ddr_burst burst = write_addr_queue[0];
          longint unsigned base = burst.addr + (longint'(burst.beats_written) << burst.size_log2);
          for (int lane = 0; lane < 16; lane++) begin
            if (vif.wstrb[lane]) memory[base+lane] = vif.wdata[lane*8+:8];
          end
          burst.beats_written++;
          if (vif.wlast != (burst.beats_written == burst.beats))
            $error("DDR wlast at beat %0d of %0d", burst.beats_written, burst.beats);
          if (burst.beats_written == burst.beats) begin
            void'(write_addr_queue.pop_front());
            burst.due_cycle = cycle + prng.range(write_latency_max, write_latency_min);
            if (write_errors_pending > 0 || in_error_range(burst.addr, burst.beats * 16)) begin
              burst.error = 1'b1;
              if (write_errors_pending > 0) write_errors_pending--;
            end
            write_resp_queue.push_back(burst);
          end
        end
      end

      // Finish a write response
      if (vif.bvalid && vif.bready) begin
        write_resp_queue[0].done_cycle = cycle;
        void'(write_resp_queue.pop_front());
        write_bursts_done++;
        b_busy = 1'b0;
      end

      // Take a read address
      if (vif.arvalid && vif.arready) begin
        mz_ddr_burst burst = new();
        int latency;
        burst.id = vif.arid;
        burst.addr = vif.araddr;
        burst.beats = int'(vif.arlen) + 1;
        burst.size_log2 = int'(vif.arsize);
        burst.request_cycle = cycle;
        burst.done_cycle = -1;
        read_log.push_back(burst);
        if (vif.arburst != 2'b01) $error("DDR read burst type %0d is not INCR", vif.arburst);
        if ((vif.araddr & 40'hfff) + (burst.beats << burst.size_log2) > 40'h1000)
          $error("DDR read burst at 0x%010x crosses a 4 KiB boundary", vif.araddr);
        if (overlaps_pending_write(burst.addr, burst.beats << burst.size_log2)) begin
          hazard_errors++;
          $error("DDR read at 0x%010x of %0d beats overlaps a write not yet answered", burst.addr,
                 burst.beats);
        end
        if (read_latency_script.size() > 0) latency = read_latency_script.pop_front();
        else latency = prng.range(read_latency_max, read_latency_min);
        if (latency > longest_read_latency) longest_read_latency = latency;
        // Data offered from due_cycle is taken one cycle later
        burst.due_cycle = cycle + latency - 1;
        burst.error = 1'b0;
        if (read_errors_pending > 0 || in_error_range(burst.addr, burst.beats * 16)) begin
          burst.error = 1'b1;
          if (read_errors_pending > 0) read_errors_pending--;
        end
        if (verbose)
          $display(
              "[%0d] ddr: read 0x%010x %0d beats latency %0d",
              cycle,
              burst.addr,
              burst.beats,
              latency
          );
        read_queue.push_back(burst);
        reads_accepted++;
      end

      // Finish a read beat
      if (vif.rvalid && vif.rready) begin
        read_beat++;
        if (read_beat == read_queue[0].beats) begin
          read_queue[0].done_cycle = cycle;
          void'(read_queue.pop_front());
          read_beat = 0;
          read_bursts_done++;
        end
        r_busy = 1'b0;
      end

      // Offer the next write response
      if (!b_busy || (vif.bvalid && vif.bready)) begin
        vif.bvalid <= 1'b0;
        b_busy = 1'b0;
        if (write_resp_queue.size() > 0 && write_resp_queue[0].due_cycle <= cycle) begin
          vif.bvalid <= 1'b1;
          vif.bid <= write_resp_queue[0].id;
          vif.bresp <= write_resp_queue[0].error ? 2'b10 : 2'b00;
          if (write_resp_queue[0].error) errors_sent++;
          b_busy = 1'b1;
        end
      end

      // Offer the next read beat
      if (!r_busy) begin
        vif.rvalid <= 1'b0;
        vif.rlast  <= 1'b0;
        if (read_queue.size() > 0 && read_queue[0].due_cycle <= cycle &&
            cycle - read_offer_cycle >= read_beat_period && !(read_beat > 0 && prng.chance(
                read_gap_percent
            ))) begin
          mz_ddr_burst burst = read_queue[0];
          logic [127:0] data = '0;
          longint unsigned base = burst.addr + (longint'(read_beat) << burst.size_log2);
          for (int lane = 0; lane < 16; lane++) begin
            if (memory.exists(base + lane)) data[lane*8+:8] = memory[base+lane];
          end
          vif.rvalid <= 1'b1;
          vif.rid <= burst.id;
          vif.rdata <= data;
          vif.rresp <= burst.error ? 2'b10 : 2'b00;
          vif.rlast <= (read_beat == burst.beats - 1);
          if (burst.error && read_beat == 0) errors_sent++;
          read_offer_cycle = cycle;
          r_busy = 1'b1;
        end
      end

      // Open the request and data channels
      vif.awready <= !write_stall && (write_addr_queue.size() + write_resp_queue.size() < max_outstanding) && !stall();
      vif.wready <= !write_stall && write_addr_queue.size() > 0 && !stall();
      vif.arready <= (read_queue.size() < max_outstanding) && !stall();
    end
  endtask
endclass
