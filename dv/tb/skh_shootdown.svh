// Shootdown commands, the per-core shootdown driver and the mark tracker

function automatic string skh_sd_type_name(bit [2:0] kind);
  case (kind)
    SDT_ADDR_ASID: return "ADDR_ASID";
    SDT_ADDR: return "ADDR";
    SDT_ASID: return "ASID";
    SDT_VMID: return "VMID";
    SDT_GPA: return "GPA";
    SDT_GLOBAL: return "GLOBAL";
    default: return $sformatf("reserved%0d", kind);
  endcase
endfunction

// One command and the page-table changes it covers. A change that needs
// several commands (one per context that uses the table) is settled when
// the last of its batch is acknowledged.
class skh_sd_batch;
  int changes[$];
  int commands_left;
endclass

class skh_sd_cmd;
  int core;
  skh_sdcmd_t cmd;
  skh_sd_batch batch;
  string label;
  longint unsigned not_before;
  longint unsigned present_cycle;
  longint unsigned accept_cycle;
  longint unsigned ack_cycle;
  bit accepted;
  bit acked;
  bit err;
  bit lost;
  int latency;

  function bit reserved();
    return cmd.kind > SDT_GLOBAL;
  endfunction

  function string describe();
    return $sformatf(
        "core %0d %s virt %0d vmid %0h asid %0h addr %h%s%s",
        core,
        skh_sd_type_name(
            cmd.kind
        ),
        cmd.virt,
        cmd.vmid,
        cmd.asid,
        cmd.addr,
        label == "" ? "" : " ",
        label
    );
  endfunction
endclass

// A translation a transactional lookup used, in the attempt it marked
class skh_sd_mark;
  skh_lookup item;
  skh_tx_rec rec;
  skh_entry_t entry;
  longint unsigned answer_cycle;
endclass

// A transaction that must abort because a shootdown of one of its marked
// translations was acknowledged
class skh_sd_doom;
  int core;
  skh_tx_rec rec;
  string why;
  longint unsigned due;
endclass

// Invariant 1 at the ports. Marks are kept per attempt. A command may abort
// every attempt holding a matching mark while it is in flight, and at its
// acknowledge every attempt that marked a matching translation before the
// command was accepted, or that got the old translation, must abort.
class skh_sd_marks;
  virtual skh_core_if vif;
  skh_tx_model tx_model;
  skh_ref_model ref_model;
  skh_scoreboard scoreboard;
  int cores;

  skh_sd_mark marks[MAX_CORES][$];
  skh_lookup waiting[MAX_CORES][$];
  skh_sd_cmd in_flight[$];
  skh_sd_doom doomed[$];
  int abort_grace = 16;

  int unsigned marks_seen;
  int unsigned dooms;
  int unsigned doomed_aborts;
  int unsigned ending_spared;
  int unsigned aborted_in_time;

  function new(virtual skh_core_if port, skh_tx_model model, skh_scoreboard board, int core_count);
    vif = port;
    tx_model = model;
    scoreboard = board;
    ref_model = board.ref_model;
    cores = core_count;
  endfunction

  task run();
    fork
      forever begin
        @(posedge vif.clk);
        step();
      end
    join_none
  endtask

  // Entry of a translation for matching. A walk that faults now (the table
  // changed since) still names the lookup's context and 4 KiB page.
  function skh_entry_t entry_of(skh_lookup item);
    skh_walk_t  walk;
    skh_entry_t entry;
    walk = ref_model.walk(item.ctx, item.va);
    if (walk.fault == FLT_NONE) return walk.entry;
    entry = '0;
    entry.vpn = item.va[49:12];
    entry.virt = item.ctx.virt;
    entry.vmid = item.ctx.virt ? item.ctx.hgatp[57:44] : 14'd0;
    entry.asid = item.ctx.virt ? item.ctx.vsatp[59:44] : item.ctx.satp[59:44];
    entry.s1size = PGSZ_4K;
    entry.size = PGSZ_4K;
    return entry;
  endfunction

  function bit rec_open(skh_tx_rec rec);
    return rec != null && !rec.committed && !rec.observed;
  endfunction

  // A transactional lookup that hits in the apply cycle marks the old entry,
  // so commands in flight may abort its transaction before the answer
  function void lookup_accepted(skh_lookup item);
    waiting[item.core].push_back(item);
    foreach (in_flight[i]) begin
      if (skh_ref_model::entry_matches(in_flight[i].cmd, entry_of(item))) begin
        tx_model.allow_abort(item.core, ABR_SHOOTDOWN);
      end
    end
  endfunction

  function void lookup_answered(skh_lookup item);
    for (int i = 0; i < waiting[item.core].size(); i++) begin
      if (waiting[item.core][i] == item) begin
        waiting[item.core].delete(i);
        break;
      end
    end
  endfunction

  // Transactional lookup answered with a translation
  function void mark(skh_lookup item);
    skh_sd_mark entry_mark;
    skh_tx_rec  rec;
    rec = tx_model.current[item.core];
    if (!rec_open(rec)) return;
    entry_mark = new();
    entry_mark.item = item;
    entry_mark.rec = rec;
    entry_mark.entry = entry_of(item);
    entry_mark.answer_cycle = cycle;
    while (marks[item.core].size() > 0 && marks[item.core][0].rec != rec) begin
      void'(marks[item.core].pop_front());
    end
    marks[item.core].push_back(entry_mark);
    marks_seen++;
    foreach (in_flight[i]) begin
      if (skh_ref_model::entry_matches(in_flight[i].cmd, entry_mark.entry)) begin
        tx_model.allow_abort(item.core, ABR_SHOOTDOWN);
      end
    end

    // An old translation after the acknowledge that covered it
    if (!scoreboard.settled(item, cycle)) begin
      doom(item.core, rec, $sformatf(
           "used a translation shot down before its answer: %s", item.describe()));
    end
  endfunction

  function void doom(int core, skh_tx_rec rec, string why);
    skh_sd_doom entry;
    foreach (doomed[i]) if (doomed[i].rec == rec) return;
    tx_model.allow_abort(core, ABR_SHOOTDOWN);
    entry = new();
    entry.core = core;
    entry.rec = rec;
    entry.why = why;
    entry.due = cycle + longint'(abort_grace);
    doomed.push_back(entry);
    dooms++;
  endfunction

  function void accepted(skh_sd_cmd command);
    in_flight.push_back(command);
    for (int c = 0; c < cores; c++) begin
      skh_tx_rec rec;
      rec = tx_model.current[c];
      if (!rec_open(rec)) continue;
      for (int i = 0; i < marks[c].size(); i++) begin
        if (marks[c][i].rec == rec && skh_ref_model::entry_matches(
                command.cmd, marks[c][i].entry
            )) begin
          tx_model.allow_abort(c, ABR_SHOOTDOWN);
        end
      end
      for (int i = 0; i < waiting[c].size(); i++) begin
        if (skh_ref_model::entry_matches(command.cmd, entry_of(waiting[c][i]))) begin
          tx_model.allow_abort(c, ABR_SHOOTDOWN);
        end
      end
    end
  endfunction

  function void acked(skh_sd_cmd command);
    foreach (in_flight[i]) begin
      if (in_flight[i] == command) begin
        in_flight.delete(i);
        break;
      end
    end
    if (command.reserved()) return;
    for (int c = 0; c < cores; c++) begin
      skh_tx_rec rec;
      rec = tx_model.current[c];
      if (rec != null && rec.observed && rec.reason == ABR_SHOOTDOWN &&
          rec.abort_cycle >= command.accept_cycle) begin
        aborted_in_time++;
      end
      if (!rec_open(rec)) continue;
      for (int i = 0; i < marks[c].size(); i++) begin
        skh_sd_mark entry_mark;
        entry_mark = marks[c][i];
        if (entry_mark.rec != rec || !skh_ref_model::entry_matches(
                command.cmd, entry_mark.entry
            )) begin
          continue;
        end

        // The commit point may have come before the apply cycle
        if (rec.ending) begin
          tx_model.allow_abort(c, ABR_SHOOTDOWN);
          ending_spared++;
          break;
        end
        if (entry_mark.answer_cycle < command.accept_cycle) begin
          doom(c, rec, $sformatf(
               "marked %s before %s was accepted", entry_mark.item.describe(), command.describe()));
          break;
        end
        if (!scoreboard.settled(entry_mark.item, cycle + 1)) begin
          doom(c, rec, $sformatf(
               "marked the old translation %s while %s was in flight",
               entry_mark.item.describe(),
               command.describe()
               ));
          break;
        end
      end
    end
  endfunction

  function void step();
    skh_sd_doom keep[$];
    if (vif.rst_n !== 1'b1) begin
      reset();
      return;
    end
    foreach (doomed[i]) begin
      skh_sd_doom entry;
      entry = doomed[i];
      if (entry.rec.committed) begin
        fail(
            $sformatf(
            "core %0d transaction %0d committed, but it %s", entry.core, entry.rec.serial, entry.why
            ));
      end else if (entry.rec.observed) begin
        doomed_aborts++;
      end else if (cycle > entry.due && tx_model.current[entry.core] == entry.rec &&
                   !entry.rec.ending) begin
        fail($sformatf(
             "core %0d transaction %0d not aborted %0d cycles after it %s",
             entry.core,
             entry.rec.serial,
             abort_grace,
             entry.why
             ));
      end else begin
        keep.push_back(entry);
      end
    end
    doomed = keep;
  endfunction

  // Reset empties every TLB, so every change is settled
  function void reset();
    for (int c = 0; c < MAX_CORES; c++) begin
      marks[c].delete();
      waiting[c].delete();
    end
    in_flight.delete();
    doomed.delete();
    ref_model.settle_all(cycle);
  endfunction

  function void report();
    if (marks_seen == 0 && dooms == 0) return;
    $display(
        "marks: %0d transactional translations marked, %0d shootdown aborts before the ack, %0d attempts still open at the ack, %0d of them aborted, %0d spared by their commit",
        marks_seen, aborted_in_time, dooms, doomed_aborts, ending_spared);
  endfunction
endclass

// Shootdown port of one core: one command outstanding, latency by type
class skh_sd_driver;
  int core;
  virtual skh_core_if vif;
  skh_ref_model ref_model;
  skh_sd_marks marks;

  int ack_bound = 5000;
  bit poking;
  skh_sdcmd_t poke_cmd;

  skh_sd_cmd queue[$];
  skh_sd_cmd presenting;
  skh_sd_cmd outstanding;

  longint unsigned reset_end_cycle;
  bit in_reset;
  skh_sd_cmd first_after_reset;

  int unsigned issued;
  int unsigned acked;
  int unsigned lost;
  int unsigned by_type[8];
  int max_latency[8];
  longint unsigned total_latency[8];

  function new(int index, virtual skh_core_if port, skh_ref_model model);
    core = index;
    vif = port;
    ref_model = model;
  endfunction

  function skh_sd_cmd post(bit [2:0] kind, bit virt, bit [13:0] vmid, bit [15:0] asid,
                           bit [63:0] addr, skh_sd_batch batch = null, string label = "");
    skh_sd_cmd command;
    command = new();
    command.core = core;
    command.cmd.kind = kind;
    command.cmd.virt = virt;
    command.cmd.vmid = virt ? vmid : 14'd0;
    command.cmd.asid = asid;
    command.cmd.addr = addr;
    command.batch = batch;
    command.label = label;
    if (batch != null) batch.commands_left++;
    queue.push_back(command);
    return command;
  endfunction

  function int pending();
    return queue.size() + (presenting != null && !poking ? 1 : 0) + (outstanding != null ? 1 : 0);
  endfunction

  function void drive_idle();
    vif.sd_req_valid <= 1'b0;
    vif.sd_req_type  <= '0;
    vif.sd_req_virt  <= 1'b0;
    vif.sd_req_vmid  <= '0;
    vif.sd_req_asid  <= '0;
    vif.sd_req_addr  <= '0;
  endfunction

  // One fixed command, presented again after every ack. It names a guest,
  // so the host lookups beside it keep their entries.
  function void poke();
    poking = 1'b1;
    poke_cmd = '0;
    poke_cmd.kind = 3'($urandom_range(4));
    poke_cmd.virt = 1'b1;
    poke_cmd.vmid = 14'($urandom);
    poke_cmd.asid = 16'($urandom);
    poke_cmd.addr = {$urandom, $urandom};
  endfunction

  function void stop_poke();
    if (!poking) return;
    poking = 1'b0;
    if (presenting != null && presenting.label == "poke") presenting = null;
    drive();
  endfunction

  function int worst_latency();
    int worst;
    worst = 0;
    foreach (max_latency[kind]) if (max_latency[kind] > worst) worst = max_latency[kind];
    return worst;
  endfunction

  function void reset_step();
    in_reset = 1'b1;
    if (presenting != null && !poking) begin
      queue.push_front(presenting);
      presenting = null;
    end
    if (outstanding != null) begin
      outstanding.lost = 1'b1;
      lost++;
      outstanding = null;
    end
    drive_idle();
  endfunction

  function void step();
    if (in_reset) begin
      in_reset = 1'b0;
      reset_end_cycle = cycle;
      first_after_reset = null;
    end
    sample_ack();
    sample_accept();
    if (outstanding != null && cycle - outstanding.accept_cycle == longint'(ack_bound)) begin
      fail($sformatf(
           "no shootdown ack %0d cycles after acceptance: %s", ack_bound, outstanding.describe()));
    end

    // Nothing else can finish once the port stops taking commands
    if (presenting != null && cycle - presenting.present_cycle == longint'(ack_bound)) begin
      fail($sformatf(
           "shootdown not accepted %0d cycles after it was presented: %s",
           ack_bound,
           presenting.describe()
           ));
      $fatal(1, "FAIL: the shootdown port does not take commands");
    end
    present();
  endfunction

  function void sample_ack();
    skh_sd_cmd command;
    if (vif.sd_ack_valid !== 1'b1) return;
    if (outstanding == null) begin
      fail($sformatf("core %0d: shootdown ack with no command outstanding", core));
      return;
    end
    command = outstanding;
    outstanding = null;
    command.acked = 1'b1;
    command.ack_cycle = cycle;
    command.err = vif.sd_ack_err === 1'b1;
    command.latency = int'(cycle - command.accept_cycle);
    acked++;
    if (command.err != command.reserved()) begin
      fail($sformatf("shootdown acknowledged with error %0d: %s", command.err, command.describe()));
    end
    by_type[command.cmd.kind]++;
    total_latency[command.cmd.kind] += longint'(command.latency);
    if (command.latency > max_latency[command.cmd.kind]) begin
      max_latency[command.cmd.kind] = command.latency;
    end
    if (command.batch != null) begin
      command.batch.commands_left--;
      if (command.batch.commands_left == 0) begin
        foreach (command.batch.changes[i]) ref_model.ack_change(command.batch.changes[i], cycle);
      end
    end
    if (marks != null) marks.acked(command);
  endfunction

  function void sample_accept();
    if (presenting == null || vif.sd_req_ready !== 1'b1) begin
      if (outstanding != null && vif.sd_req_ready === 1'b1) begin
        fail($sformatf(
             "core %0d: shootdown ready high before the ack of %s", core, outstanding.describe()));
      end
      return;
    end
    if (outstanding != null) begin
      fail($sformatf(
           "core %0d: second shootdown accepted before the ack of %s", core, outstanding.describe()
           ));
    end
    presenting.accepted = 1'b1;
    presenting.accept_cycle = cycle;
    outstanding = presenting;
    presenting = null;
    issued++;
    if (marks != null) marks.accepted(outstanding);
  endfunction

  function void present();
    if (poking && presenting == null && outstanding == null) begin
      void'(post(poke_cmd.kind, poke_cmd.virt, poke_cmd.vmid, poke_cmd.asid, poke_cmd.addr, null,
                 "poke"));
    end
    if (presenting == null && outstanding == null && queue.size() > 0 &&
        cycle >= queue[0].not_before) begin
      presenting = queue.pop_front();
      presenting.present_cycle = cycle + 1;
      if (first_after_reset == null && cycle == reset_end_cycle && reset_end_cycle != 0) begin
        first_after_reset = presenting;
      end
    end
    drive();
  endfunction

  function void drive();
    if (presenting == null) begin
      drive_idle();
      return;
    end
    vif.sd_req_valid <= 1'b1;
    vif.sd_req_type  <= presenting.cmd.kind;
    vif.sd_req_virt  <= presenting.cmd.virt;
    vif.sd_req_vmid  <= presenting.cmd.vmid;
    vif.sd_req_asid  <= presenting.cmd.asid;
    vif.sd_req_addr  <= presenting.cmd.addr;
  endfunction

  function void report();
    string text;
    if (issued == 0 && lost == 0) return;
    text = "";
    for (int kind = 0; kind < 8; kind++) begin
      if (by_type[kind] != 0) begin
        text = {
          text,
          $sformatf(
              " %s %0d (max %0d)", skh_sd_type_name(3'(kind)), by_type[kind], max_latency[kind]
          )
        };
      end
    end
    $display("shootdowns core %0d: %0d accepted, %0d acknowledged, %0d lost at reset:%s", core,
             issued, acked, lost, text);
  endfunction
endclass
