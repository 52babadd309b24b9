// Unit testbench of skh_wcache
`ifndef TB_WALKERS
`define TB_WALKERS 6
`endif
`ifndef TB_OPS
`define TB_OPS 4000
`endif

module tb_wcache;
  import skh_tb_pkg::*;

  localparam int WALKERS = `TB_WALKERS;
  localparam int OPS = `TB_OPS;
  localparam int ENTRIES = 64;
  localparam int GROUP_SIZE = ENTRIES / GROUPS;
  localparam int LVL_W = 2;
  localparam int PERM_W = 5;
  // A lookup is answered three cycles after the cache takes it, and its
  // grant shows one cycle after the take.
  localparam int RSP_DELAY = 3;
  localparam int GRANT_DELAY = 1;
  localparam int WATCHDOG = 2000000;

  // Walk-cache group masks of the four partitions
  localparam bit [GROUPS-1:0] PART_GROUPS[PARTS] = '{8'hFF, 8'h0F, 8'hF0, 8'h01};

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [WALKERS-1:0] lk_valid;
  logic [WALKERS-1:0] lk_gstage;
  logic [WALKERS-1:0] lk_virt;
  logic [WALKERS*VMID_W-1:0] lk_vmid;
  logic [WALKERS*ASID_W-1:0] lk_asid;
  logic [WALKERS-1:0] lk_sv48;
  logic [WALKERS*VPN_W-1:0] lk_key;
  wire [WALKERS-1:0] lk_grant;
  wire [WALKERS-1:0] s1_rsp_valid;
  wire s1_rsp_hit;
  wire [LVL_W-1:0] s1_rsp_level;
  wire [GPPN_W-1:0] s1_rsp_ppn;
  wire s1_rsp_global;
  wire [WALKERS-1:0] g_rsp_valid;
  wire g_rsp_hit;
  wire [LVL_W-1:0] g_rsp_level;
  wire g_rsp_leaf;
  wire [PPN_W-1:0] g_rsp_ppn;
  wire [PERM_W-1:0] g_rsp_perm;
  logic [WALKERS-1:0] fl_valid;
  logic [WALKERS-1:0] fl_gstage;
  logic [WALKERS*VPN_W-1:0] fl_key;
  logic [WALKERS*LVL_W-1:0] fl_level;
  logic [WALKERS-1:0] fl_leaf;
  logic [WALKERS*GPPN_W-1:0] fl_ppn;
  logic [WALKERS-1:0] fl_global;
  logic [WALKERS*PERM_W-1:0] fl_perm;
  logic [WALKERS*PART_W-1:0] fl_part;
  wire [WALKERS-1:0] fl_grant;
  logic [CFG_W-1:0] cfg;
  logic inv_valid;
  logic [SDC_W-1:0] inv_cmd;
  logic [SD_TAG_W-1:0] inv_tag;
  wire inv_done;
  wire [SD_TAG_W-1:0] inv_done_tag;

  skh_wcache #(
      .WALKERS(WALKERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid_i(lk_valid),
      .lk_gstage_i(lk_gstage),
      .lk_virt_i(lk_virt),
      .lk_vmid_i(lk_vmid),
      .lk_asid_i(lk_asid),
      .lk_sv48_i(lk_sv48),
      .lk_key_i(lk_key),
      .lk_grant_o(lk_grant),
      .s1_rsp_valid_o(s1_rsp_valid),
      .s1_rsp_hit_o(s1_rsp_hit),
      .s1_rsp_level_o(s1_rsp_level),
      .s1_rsp_ppn_o(s1_rsp_ppn),
      .s1_rsp_global_o(s1_rsp_global),
      .g_rsp_valid_o(g_rsp_valid),
      .g_rsp_hit_o(g_rsp_hit),
      .g_rsp_level_o(g_rsp_level),
      .g_rsp_leaf_o(g_rsp_leaf),
      .g_rsp_ppn_o(g_rsp_ppn),
      .g_rsp_perm_o(g_rsp_perm),
      .fl_valid_i(fl_valid),
      .fl_gstage_i(fl_gstage),
      .fl_virt_i(lk_virt),
      .fl_vmid_i(lk_vmid),
      .fl_asid_i(lk_asid),
      .fl_sv48_i(lk_sv48),
      .fl_key_i(fl_key),
      .fl_level_i(fl_level),
      .fl_leaf_i(fl_leaf),
      .fl_ppn_i(fl_ppn),
      .fl_global_i(fl_global),
      .fl_perm_i(fl_perm),
      .fl_part_i(fl_part),
      .fl_grant_o(fl_grant),
      .cfg_i(cfg),
      .inv_valid_i(inv_valid),
      .inv_cmd_i(inv_cmd),
      .inv_tag_i(inv_tag),
      .inv_done_o(inv_done),
      .inv_done_tag_o(inv_done_tag)
  );

  always #5 clk = ~clk;

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Reference model, one array per cache, with the replacement rule of the
  // specification: same key first, then the lowest free allowed entry, then
  // the next allowed entry from the replacement pointer.
  typedef struct {
    bit valid;
    bit virt;
    bit [VMID_W-1:0] vmid;
    bit [ASID_W-1:0] asid;
    bit sv48;
    bit [VPN_W-1:0] key;
    bit [LVL_W-1:0] level;
    bit leaf;
    bit [GPPN_W-1:0] ppn;
    bit global_bit;
    bit [PERM_W-1:0] perm;
  } entry_t;

  typedef struct {
    bit gstage;
    bit virt;
    bit [VMID_W-1:0] vmid;
    bit [ASID_W-1:0] asid;
    bit sv48;
    bit [VPN_W-1:0] key;
    bit [LVL_W-1:0] level;
    bit leaf;
    bit [GPPN_W-1:0] ppn;
    bit global_bit;
    bit [PERM_W-1:0] perm;
    bit [PART_W-1:0] part;
  } req_t;

  typedef struct {
    bit hit;
    bit [LVL_W-1:0] level;
    bit leaf;
    bit [GPPN_W-1:0] ppn;
    bit global_bit;
    bit [PERM_W-1:0] perm;
  } answer_t;

  entry_t model[2][ENTRIES];
  int pointer[2];
  int fills_taken[2];

  function automatic bit [VPN_W-1:0] level_mask(bit [LVL_W-1:0] level);
    return {VPN_W{1'b1}} << (9 * int'(level));
  endfunction

  function automatic bit same_tags(entry_t e, req_t r);
    return e.virt == r.virt && e.vmid == r.vmid && e.asid == r.asid && e.sv48 == r.sv48;
  endfunction

  function automatic void model_fill(req_t r);
    int c = r.gstage ? 1 : 0;
    bit [VPN_W-1:0] key = r.key & level_mask(r.level);
    bit [GROUPS-1:0] groups = PART_GROUPS[r.part];
    int target = -1;
    for (int e = 0; e < ENTRIES && target < 0; e++) begin
      if (model[c][e].valid && same_tags(
              model[c][e], r
          ) && model[c][e].level == r.level && model[c][e].leaf == r.leaf &&
              model[c][e].key == key) begin
        target = e;
      end
    end
    for (int e = 0; e < ENTRIES && target < 0; e++) begin
      if (groups[e/GROUP_SIZE] && !model[c][e].valid) target = e;
    end
    if (target < 0) begin
      for (int e = pointer[c]; e < ENTRIES && target < 0; e++) begin
        if (groups[e/GROUP_SIZE]) target = e;
      end
      for (int e = 0; e < ENTRIES && target < 0; e++) begin
        if (groups[e/GROUP_SIZE]) target = e;
      end
      if (target >= 0) pointer[c] = (target + 1) % ENTRIES;
    end
    if (target < 0) return;
    fills_taken[c]++;
    model[c][target].valid = 1'b1;
    model[c][target].virt = r.virt;
    model[c][target].vmid = r.vmid;
    model[c][target].asid = r.asid;
    model[c][target].sv48 = r.sv48;
    model[c][target].key = key;
    model[c][target].level = r.level;
    model[c][target].leaf = r.leaf;
    model[c][target].ppn = r.ppn;
    model[c][target].global_bit = r.global_bit;
    model[c][target].perm = r.perm;
  endfunction

  // A leaf is the deepest hit, then table entries by level
  function automatic int rank_of(entry_t m);
    return m.leaf ? 0 : int'(m.level);
  endfunction

  function automatic answer_t model_lookup(req_t r);
    answer_t a = '{default: 0};
    int c = r.gstage ? 1 : 0;
    int best = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      entry_t m = model[c][e];
      if (!m.valid || m.virt != r.virt || m.asid != r.asid || m.sv48 != r.sv48) continue;
      if (r.virt && m.vmid != r.vmid) continue;
      if (((m.key ^ r.key) & level_mask(m.level)) != '0) continue;
      if (best < 0 || rank_of(m) < rank_of(model[c][best])) best = e;
    end
    if (best < 0) return a;
    a.hit = 1'b1;
    a.level = model[c][best].level;
    a.leaf = model[c][best].leaf;
    a.ppn = model[c][best].ppn;
    a.global_bit = model[c][best].global_bit;
    a.perm = model[c][best].perm;
    return a;
  endfunction

  // Shootdown table of the specification, walk-cache column
  function automatic void model_inv(bit [SDC_W-1:0] cmd);
    bit [SDT_W-1:0] kind = cmd[SDC_TYPE_LSB+:SDT_W];
    bit virt = cmd[SDC_VIRT];
    bit [VMID_W-1:0] vmid = cmd[SDC_VMID_LSB+:VMID_W];
    bit [ASID_W-1:0] asid = cmd[SDC_ASID_LSB+:ASID_W];
    bit [VPN_W-1:0] page = cmd[SDC_ADDR_LSB+12+:VPN_W];
    for (int e = 0; e < ENTRIES; e++) begin
      entry_t m = model[0][e];
      bit context_match = m.virt == virt && (!virt || m.vmid == vmid);
      bit covers = ((m.key ^ page) & level_mask(m.level)) == '0;
      bit hit = 0;
      case (kind)
        SDT_ADDR_ASID: hit = context_match && m.asid == asid && covers;
        SDT_ADDR: hit = context_match && covers;
        SDT_ASID: hit = context_match && m.asid == asid;
        SDT_VMID: hit = context_match;
        SDT_GLOBAL: hit = 1;
        default: hit = 0;
      endcase
      if (hit) model[0][e].valid = 0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      entry_t m = model[1][e];
      bit covers = ((m.key ^ page) & level_mask(m.level)) == '0;
      bit hit = 0;
      case (kind)
        SDT_VMID: hit = virt && m.vmid == vmid;
        SDT_GPA: hit = m.vmid == vmid && covers;
        SDT_GLOBAL: hit = 1;
        default: hit = 0;
      endcase
      if (hit) model[1][e].valid = 0;
    end
  endfunction

  // Stimulus
  task automatic idle_all();
    lk_valid  = '0;
    fl_valid  = '0;
    inv_valid = 1'b0;
  endtask

  task automatic drive_lookup(int w, req_t r);
    lk_valid[w] = 1'b1;
    lk_gstage[w] = r.gstage;
    lk_virt[w] = r.virt;
    lk_vmid[w*VMID_W+:VMID_W] = r.vmid;
    lk_asid[w*ASID_W+:ASID_W] = r.asid;
    lk_sv48[w] = r.sv48;
    lk_key[w*VPN_W+:VPN_W] = r.key;
  endtask

  task automatic drive_fill(int w, req_t r);
    fl_valid[w] = 1'b1;
    fl_gstage[w] = r.gstage;
    lk_virt[w] = r.virt;
    lk_vmid[w*VMID_W+:VMID_W] = r.vmid;
    lk_asid[w*ASID_W+:ASID_W] = r.asid;
    lk_sv48[w] = r.sv48;
    fl_key[w*VPN_W+:VPN_W] = r.key;
    fl_level[w*LVL_W+:LVL_W] = r.level;
    fl_leaf[w] = r.leaf;
    fl_ppn[w*GPPN_W+:GPPN_W] = r.ppn;
    fl_global[w] = r.global_bit;
    fl_perm[w*PERM_W+:PERM_W] = r.perm;
    fl_part[w*PART_W+:PART_W] = r.part;
  endtask

  function automatic answer_t dut_answer(bit gstage);
    answer_t a = '{default: 0};
    if (gstage) begin
      a.hit   = g_rsp_hit;
      a.level = g_rsp_level;
      a.leaf  = g_rsp_leaf;
      a.ppn   = {{(GPPN_W - PPN_W) {1'b0}}, g_rsp_ppn};
      a.perm  = g_rsp_perm;
    end else begin
      a.hit = s1_rsp_hit;
      a.level = s1_rsp_level;
      a.ppn = s1_rsp_ppn;
      a.global_bit = s1_rsp_global;
    end
    return a;
  endfunction

  function automatic string show(answer_t a);
    return $sformatf(
        "hit %0b level %0d leaf %0b ppn %h global %0b perm %b",
        a.hit,
        a.level,
        a.leaf,
        a.ppn,
        a.global_bit,
        a.perm
    );
  endfunction

  function automatic bit same_answer(answer_t a, answer_t b);
    if (a.hit != b.hit) return 0;
    if (!a.hit) return 1;
    return a.level == b.level && a.leaf == b.leaf && a.ppn == b.ppn &&
        a.global_bit == b.global_bit && a.perm == b.perm;
  endfunction

  // Hold a request until its grant, then drop it after the clock edge
  task automatic wait_lookup_grant(int w, output bit granted);
    int waited = 0;
    #1;
    while (!lk_grant[w] && waited < 100) begin
      @(negedge clk);
      #1;
      waited++;
    end
    granted = lk_grant[w];
    @(posedge clk);
    #1 lk_valid[w] = 1'b0;
  endtask

  task automatic wait_fill_grant(int w, output bit granted);
    int waited = 0;
    #1;
    while (!fl_grant[w] && waited < 100) begin
      @(negedge clk);
      #1;
      waited++;
    end
    granted = fl_grant[w];
    @(posedge clk);
    #1 fl_valid[w] = 1'b0;
  endtask

  // One lookup from walker w, checked against the model when it is answered
  task automatic lookup_check(int w, req_t r, input string what);
    answer_t want = model_lookup(r);
    answer_t got;
    bit granted;
    int waited = 0;
    drive_lookup(w, r);
    wait_lookup_grant(w, granted);
    if (!granted) begin
      fail($sformatf("%s: lookup of walker %0d never granted", what, w));
      return;
    end
    while (!(r.gstage ? g_rsp_valid[w] : s1_rsp_valid[w]) && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 20) begin
      fail($sformatf("%s: lookup of walker %0d never answered", what, w));
      return;
    end
    if (waited != RSP_DELAY - GRANT_DELAY) begin
      fail($sformatf("%s: answer %0d cycles after the grant", what, waited));
    end
    got = dut_answer(r.gstage);
    if (!same_answer(got, want)) begin
      fail($sformatf(
           "%s: %s lookup key %h: got %s, model %s",
           what,
           r.gstage ? "G" : "S1",
           r.key,
           show(
               got
           ),
           show(
               want
           )
           ));
    end
  endtask

  // One fill from walker w, applied to the model when it is granted
  task automatic fill_one(int w, req_t r);
    bit granted;
    drive_fill(w, r);
    wait_fill_grant(w, granted);
    if (!granted) fail($sformatf("fill of walker %0d never granted", w));
    model_fill(r);
    repeat (3) @(negedge clk);
  endtask

  task automatic shootdown(bit [SDC_W-1:0] cmd);
    bit [SD_TAG_W-1:0] tag = SD_TAG_W'($urandom);
    @(negedge clk);
    inv_valid = 1'b1;
    inv_cmd   = cmd;
    inv_tag   = tag;
    @(negedge clk);
    inv_valid = 1'b0;
    model_inv(cmd);
    if (!inv_done || inv_done_tag != tag) fail("shootdown not answered one cycle after apply");
    @(negedge clk);
    if (inv_done) fail("second shootdown answer");
  endtask

  // Small key space, so lookups hit often
  function automatic req_t random_req(bit gstage);
    req_t r;
    r.gstage = gstage;
    r.virt   = gstage ? 1'b1 : 1'($urandom_range(0, 1));
    r.vmid   = VMID_W'($urandom_range(1, 2));
    if (!r.virt) r.vmid = '0;
    r.asid = gstage ? '0 : ASID_W'($urandom_range(1, 2));
    r.sv48 = 1'($urandom_range(0, 1));
    r.key = '0;
    r.key[8:0] = 9'($urandom_range(0, 3));
    r.key[17:9] = 9'($urandom_range(0, 3));
    r.key[26:18] = 9'($urandom_range(0, 1));
    r.key[35:27] = 9'($urandom_range(0, 1));
    r.leaf = gstage ? 1'($urandom_range(0, 1)) : 1'b0;
    r.level = r.leaf ? LVL_W'($urandom_range(0, 2)) : LVL_W'($urandom_range(1, 3));
    r.ppn = GPPN_W'({$urandom, $urandom});
    if (gstage) r.ppn[GPPN_W-1:PPN_W] = '0;
    r.global_bit = gstage ? 1'b0 : 1'($urandom_range(0, 1));
    r.perm = gstage ? PERM_W'($urandom) : '0;
    r.part = PART_W'($urandom_range(0, PARTS - 1));
    return r;
  endfunction

  function automatic bit [SDC_W-1:0] random_cmd();
    bit [SDC_W-1:0] cmd = '0;
    req_t r = random_req(1'($urandom_range(0, 1)));
    cmd[SDC_TYPE_LSB+:SDT_W] = SDT_W'($urandom_range(0, 7));
    cmd[SDC_VIRT] = 1'($urandom_range(0, 1));
    cmd[SDC_VMID_LSB+:VMID_W] = cmd[SDC_VIRT] ? VMID_W'($urandom_range(1, 2)) :
        VMID_W'($urandom_range(0, 2));
    cmd[SDC_ASID_LSB+:ASID_W] = ASID_W'($urandom_range(1, 2));
    cmd[SDC_ADDR_LSB+12+:VPN_W] = r.key;
    return cmd;
  endfunction

  function automatic bit [SDC_W-1:0] make_cmd(bit [SDT_W-1:0] kind, bit virt, bit [VMID_W-1:0] vmid,
                                              bit [ASID_W-1:0] asid, bit [VPN_W-1:0] page);
    bit [SDC_W-1:0] cmd = '0;
    cmd[SDC_TYPE_LSB+:SDT_W] = kind;
    cmd[SDC_VIRT] = virt;
    cmd[SDC_VMID_LSB+:VMID_W] = vmid;
    cmd[SDC_ASID_LSB+:ASID_W] = asid;
    cmd[SDC_ADDR_LSB+12+:VPN_W] = page;
    return cmd;
  endfunction

  // Every key of the model looked up again
  task automatic sweep(input string what);
    for (int c = 0; c < 2; c++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        req_t r;
        if (!model[c][e].valid) continue;
        r = '{default: 0};
        r.gstage = c[0];
        r.virt = model[c][e].virt;
        r.vmid = model[c][e].vmid;
        r.asid = model[c][e].asid;
        r.sv48 = model[c][e].sv48;
        r.key = model[c][e].key | VPN_W'($urandom_range(0, 511));
        lookup_check($urandom_range(0, WALKERS - 1), r, what);
      end
    end
  endtask

  // Phases
  task automatic phase_deepest();
    req_t r = random_req(1'b0);
    req_t q;
    r.virt = 1'b0;
    r.vmid = '0;
    for (int l = 3; l >= 1; l--) begin
      q = r;
      q.level = LVL_W'(l);
      q.ppn = GPPN_W'(l * 1000 + 7);
      fill_one(0, q);
      lookup_check(1, r, "deepest level");
    end
    q = r;
    q.asid = r.asid ^ 16'h0003;
    lookup_check(2 % WALKERS, q, "other ASID");
    q = r;
    q.sv48 = !r.sv48;
    lookup_check(2 % WALKERS, q, "other mode");
    q = r;
    q.key[35:27] = q.key[35:27] ^ 9'h1;
    lookup_check(3 % WALKERS, q, "other root index");
    shootdown(make_cmd(SDT_GLOBAL, 0, 0, 0, '0));
    lookup_check(0, r, "after global");
  endtask

  task automatic phase_random(int ops);
    for (int i = 0; i < ops; i++) begin
      int pick = $urandom_range(0, 99);
      int w = $urandom_range(0, WALKERS - 1);
      if (pick < 50) lookup_check(w, random_req(1'($urandom_range(0, 1))), "random lookup");
      else if (pick < 88) fill_one(w, random_req(1'($urandom_range(0, 1))));
      else shootdown(random_cmd());
    end
    sweep("random sweep");
  endtask

  // Each shootdown type against a full set of entries of two contexts
  task automatic phase_types();
    for (int kind = 0; kind < 8; kind++) begin
      shootdown(make_cmd(SDT_GLOBAL, 0, 0, 0, '0));
      for (int i = 0; i < 48; i++) fill_one($urandom_range(0, WALKERS - 1), random_req(1'(i % 2)));
      shootdown(make_cmd(
                SDT_W'(kind),
                1'($urandom_range(
                    0, 1
                )),
                VMID_W'($urandom_range(
                    1, 2
                )),
                ASID_W'($urandom_range(
                    1, 2
                )),
                random_req(
                    0).key
                ));
      sweep($sformatf("after type %0d", kind));
      for (int i = 0; i < 40; i++) lookup_check(0, random_req(1'(i % 2)), "type probe");
    end
  endtask

  // Partition 3 thrashes its one group while partition 2 keeps its own
  task automatic phase_groups();
    req_t kept[$];
    req_t r;
    shootdown(make_cmd(SDT_GLOBAL, 0, 0, 0, '0));
    for (int i = 0; i < 16; i++) begin
      r = random_req(1'(i % 2));
      r.key[35:27] = 9'(i);
      r.part = 2;
      kept.push_back(r);
      fill_one(0, r);
    end
    for (int i = 0; i < 80; i++) begin
      r = random_req(1'(i % 2));
      r.key[35:27] = 9'(100 + i);
      r.part = 3;
      fill_one(1, r);
    end
    foreach (kept[i]) begin
      if (!model_lookup(kept[i]).hit) fail("model lost an entry of another partition");
      lookup_check(2 % WALKERS, kept[i], "entry of another partition group");
    end
    for (int c = 0; c < 2; c++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (model[c][e].valid && model[c][e].key[35:27] >= 100 && e >= GROUP_SIZE) begin
          fail("model placed an entry outside its groups");
        end
      end
    end
    sweep("group sweep");
  endtask

  // A lookup that meets an apply cycle of a command reaching its context
  // misses, and so does a fill that does. The near command reaches the
  // context and matches no entry, so only the race can make the difference.
  // The far command is of another context and changes nothing.
  bit race_seen;
  answer_t race_answer;

  always @(negedge clk) begin
    if (s1_rsp_valid[1]) begin
      race_seen   = 1'b1;
      race_answer = dut_answer(1'b0);
    end
  end

  // Cycle c of a race is the take for c = 0, then the compare, the select and
  // the answer for a lookup, or the array's compare and the write for a fill.
  task automatic race_cycles(int delay, bit [SDC_W-1:0] cmd, bit lookup, int w);
    inv_cmd = cmd;
    for (int c = 0; c < RSP_DELAY + 2; c++) begin
      inv_valid = (c == delay);
      @(posedge clk);
      #1;
      if (c == 0) begin
        if (lookup) lk_valid[w] = 1'b0;
        else fl_valid[w] = 1'b0;
      end
      if (c == GRANT_DELAY - 1 && !(lookup ? lk_grant[w] : fl_grant[w])) begin
        fail($sformatf(
             "race %s not granted %0d cycle after its take", lookup ? "lookup" : "fill", GRANT_DELAY
             ));
      end
    end
    inv_valid = 1'b0;
  endtask

  task automatic phase_apply_races();
    req_t r;
    bit [SDC_W-1:0] cmd;
    bit [SDC_W-1:0] other;
    bit [VPN_W-1:0] far_page;
    other = make_cmd(SDT_ASID, 1'b1, 14'h3FFF, 16'hBEEF, '0);
    for (int near = 0; near < 2; near++) begin
      for (int delay = 0; delay < 5; delay++) begin
        answer_t got;
        bit killed;
        shootdown(make_cmd(SDT_GLOBAL, 0, 0, 0, '0));
        r = random_req(1'b0);
        far_page = r.key;
        far_page[36] = 1'b1;
        cmd = near ? make_cmd(SDT_ADDR_ASID, r.virt, r.vmid, r.asid, far_page) : other;
        fill_one(0, r);
        @(negedge clk);
        race_seen = 1'b0;
        drive_lookup(1, r);
        race_cycles(delay, cmd, 1'b1, 1);
        @(negedge clk);
        if (!race_seen) fail("race lookup never answered");
        got = race_answer;
        killed = near && (delay == 1 || delay == 2);
        if (killed && got.hit) begin
          fail($sformatf("hit across an apply %0d cycles after the take", delay));
        end
        if (!killed && !got.hit) begin
          fail($sformatf("miss with an apply %0d cycles after the take, %s command", delay,
                         near ? "near" : "far"));
        end
        repeat (3) @(negedge clk);
      end
      for (int delay = 0; delay < 5; delay++) begin
        answer_t want;
        bit dropped;
        shootdown(make_cmd(SDT_GLOBAL, 0, 0, 0, '0));
        r = random_req(1'b1);
        far_page = r.key;
        far_page[36] = 1'b1;
        cmd = near ? make_cmd(SDT_GPA, 1'b1, r.vmid, '0, far_page) : other;
        @(negedge clk);
        drive_fill(2 % WALKERS, r);
        race_cycles(delay, cmd, 1'b0, 2 % WALKERS);
        repeat (2) @(negedge clk);
        dropped = near && delay <= 2;
        if (!dropped) model_fill(r);
        want = model_lookup(r);
        if (dropped && want.hit) fail("model holds a dropped fill");
        lookup_check(0, r, $sformatf("fill with an apply %0d cycles after the take, %s command",
                                     delay, near ? "near" : "far"));
      end
    end
  endtask

  // Every walker at once
  task automatic phase_concurrent();
    req_t reqs[WALKERS];
    answer_t want[WALKERS];
    bit seen[WALKERS];
    shootdown(make_cmd(SDT_GLOBAL, 0, 0, 0, '0));
    for (int w = 0; w < WALKERS; w++) begin
      reqs[w] = random_req(1'(w % 2));
      reqs[w].key[35:27] = 9'(w);
      reqs[w].part = 0;
      drive_fill(w, reqs[w]);
    end
    for (int t = 0; t < 4 * WALKERS && fl_valid != '0; t++) begin
      bit [WALKERS-1:0] taken;
      #1 taken = fl_grant;
      @(posedge clk);
      #1 fl_valid = fl_valid & ~taken;
    end
    if (fl_valid != '0) fail("concurrent fills not all granted");
    fl_valid = '0;
    repeat (4) @(negedge clk);
    foreach (reqs[w]) model_fill(reqs[w]);
    for (int w = 0; w < WALKERS; w++) begin
      want[w] = model_lookup(reqs[w]);
      if (!want[w].hit) fail("model misses a concurrent fill");
      drive_lookup(w, reqs[w]);
      seen[w] = 0;
    end
    for (int t = 0; t < 8 * WALKERS; t++) begin
      bit [WALKERS-1:0] taken;
      #1 taken = lk_grant;
      @(posedge clk);
      #1 lk_valid = lk_valid & ~taken;
      for (int w = 0; w < WALKERS; w++) begin
        if (reqs[w].gstage ? g_rsp_valid[w] : s1_rsp_valid[w]) begin
          if (seen[w]) fail("walker answered twice");
          seen[w] = 1;
          if (!same_answer(dut_answer(reqs[w].gstage), want[w])) begin
            fail($sformatf(
                 "concurrent lookup of walker %0d: got %s, model %s",
                 w,
                 show(
                     dut_answer(reqs[w].gstage)
                 ),
                 show(
                     want[w]
                 )
                 ));
          end
        end
      end
    end
    foreach (seen[w]) if (!seen[w]) fail($sformatf("walker %0d never answered", w));
    lk_valid = '0;
    shootdown(make_cmd(SDT_GLOBAL, 0, 0, 0, '0));
  endtask

  // Fills in consecutive cycles into a full group. Each takes its victim
  // from the pointer, and a fill picked in the cycle after another one moved
  // the pointer still gets the next entry.
  task automatic phase_back_to_back();
    req_t r;
    req_t reqs[WALKERS];
    shootdown(make_cmd(SDT_GLOBAL, 0, 0, 0, '0));
    for (int i = 0; i < GROUP_SIZE + 3; i++) begin
      r = random_req(1'b0);
      r.key[35:27] = 9'(300 + i);
      r.part = 3;
      fill_one(0, r);
    end
    for (int w = 0; w < WALKERS; w++) begin
      reqs[w] = random_req(1'b0);
      reqs[w].key[35:27] = 9'(400 + w);
      reqs[w].part = 3;
      drive_fill(w, reqs[w]);
    end
    for (int t = 0; t < 4 * WALKERS && fl_valid != '0; t++) begin
      bit [WALKERS-1:0] taken;
      #1 taken = fl_grant;
      foreach (reqs[w]) if (taken[w]) model_fill(reqs[w]);
      @(posedge clk);
      #1 fl_valid = fl_valid & ~taken;
    end
    if (fl_valid != '0) fail("back-to-back fills not all granted");
    fl_valid = '0;
    repeat (4) @(negedge clk);
    sweep("back-to-back fills");
  endtask

  // Main
  initial begin
    cfg = '0;
    for (int p = 0; p < PARTS; p++) begin
      cfg[CFG_PM_LSB+p*PM_W+PM_WC_LSB+:GROUPS] = PART_GROUPS[p];
    end
    lk_gstage = '0;
    lk_virt = '0;
    lk_vmid = '0;
    lk_asid = '0;
    lk_sv48 = '0;
    lk_key = '0;
    fl_gstage = '0;
    fl_key = '0;
    fl_level = '0;
    fl_leaf = '0;
    fl_ppn = '0;
    fl_global = '0;
    fl_perm = '0;
    fl_part = '0;
    inv_cmd = '0;
    inv_tag = '0;
    idle_all();
    for (int c = 0; c < 2; c++) begin
      pointer[c] = 0;
      fills_taken[c] = 0;
      for (int e = 0; e < ENTRIES; e++) model[c][e] = '{default: 0};
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("cycle %0d: %s", cycle, "phase_deepest");
    phase_deepest();
    $display("cycle %0d: %s", cycle, "phase_types");
    phase_types();
    $display("cycle %0d: %s", cycle, "phase_groups");
    phase_groups();
    $display("cycle %0d: %s", cycle, "phase_apply_races");
    phase_apply_races();
    $display("cycle %0d: %s", cycle, "phase_concurrent");
    phase_concurrent();
    $display("cycle %0d: %s", cycle, "phase_back_to_back");
    phase_back_to_back();
    $display("cycle %0d: %s", cycle, "phase_random");
    phase_random(OPS);

    if (fills_taken[0] < 100 || fills_taken[1] < 100) fail("too few fills reached the model");
    if (errors == 0) begin
      $display("PASS tb_wcache WALKERS=%0d fills S1 %0d G %0d", WALKERS, fills_taken[0],
               fills_taken[1]);
    end else begin
      $fatal(1, "FAIL tb_wcache: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
