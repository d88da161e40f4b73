// Unit models, reference model and checks of the pipeline testbench

// ---------------------------------------------------------------------------------------------
// Reference state

line_t lines[NumLines];
line_data_t chiplet_val[NumLines];
line_data_t glob[NumLines];
int out_tok[NumLines];
bit out_own[NumLines];
int in_flight_tok[NumLines];

typedef struct {
  fe_req_t fe;
  int lno;
  sector_data_t want;
  bit device_store;
  longint born;
} pend_t;

pend_t pend[int];
fe_req_t gen_q[$];
int issued;
int answered;
int store_dones;
int clean_misses;
int merged_stores;
int bypasses;
int escalations;
int hold_drains;
int need_raises[$];
int hold_unserved;
line_t escalated_lines[$];

// Name of a line
function automatic int line_no(line_t line);
  for (int i = 0; i < NumLines; i++) begin
    if (lines[i] == line) return i;
  end
  return -1;
endfunction

function automatic int rnd(int lo, int hi);
  return lo + int'($urandom_range(hi - lo));
endfunction

function automatic bit chance(int percent);
  return int'($urandom_range(99)) < percent;
endfunction

// Atomic operation as the port defines it
function automatic logic [63:0] ref_amo(amo_op_e op, amo_size_e size, logic [63:0] old,
                                        logic [63:0] operand, logic [63:0] compare,
                                        output bit write);
  logic [63:0] result;
  logic [63:0] mask;
  longint signed a;
  longint signed b;
  mask = (size == AMO_SIZE_64) ? '1 : 64'h0000_0000_ffff_ffff;
  old &= mask;
  operand &= mask;
  compare &= mask;
  if (size == AMO_SIZE_64) begin
    a = old;
    b = operand;
  end else begin
    a = longint'(signed'(old[31:0]));
    b = longint'(signed'(operand[31:0]));
  end
  write = 1'b1;
  case (op)
    AMO_ADD:  result = old + operand;
    AMO_AND:  result = old & operand;
    AMO_OR:   result = old | operand;
    AMO_XOR:  result = old ^ operand;
    AMO_SMAX: result = (a > b) ? old : operand;
    AMO_SMIN: result = (a < b) ? old : operand;
    AMO_UMAX: result = (old > operand) ? old : operand;
    AMO_UMIN: result = (old < operand) ? old : operand;
    AMO_SWAP: result = operand;
    default: begin
      write  = (old == compare);
      result = write ? operand : old;
    end
  endcase
  return result & mask;
endfunction

// Apply an accepted request to the chiplet view and return what it must answer
function automatic sector_data_t accept_req(fe_req_t fe, int lno);
  int base;
  int off;
  int nbytes;
  logic [63:0] old;
  logic [63:0] operand;
  logic [63:0] compare;
  logic [63:0] result;
  sector_data_t value;
  sector_data_t answer;
  bit write;
  base   = addr_sector(fe.req.addr) ? SectorBits : 0;
  value  = chiplet_val[lno][base+:SectorBits];
  answer = '0;
  case (fe.req.op)
    OP_LOAD: answer = value;
    OP_STORE: begin
      for (int b = 0; b < SectorBytes; b++) begin
        if (fe.req.mask[b]) value[b*8+:8] = fe.req.data[b*8+:8];
      end
    end
    default: begin
      off = int'(fe.req.addr[SectorOffsetW-1:0]);
      nbytes = (fe.req.amo_size == AMO_SIZE_64) ? 8 : 4;
      old = '0;
      operand = '0;
      compare = '0;
      for (int b = 0; b < nbytes; b++) begin
        old[b*8+:8] = value[(off+b)*8+:8];
        operand[b*8+:8] = fe.req.data[(off+b)*8+:8];
        compare[b*8+:8] = fe.req.data[((off^32)+b)*8+:8];
      end
      result = ref_amo(fe.req.amo_op, fe.req.amo_size, old, operand, compare, write);
      for (int b = 0; b < nbytes; b++) begin
        answer[(off+b)*8+:8] = old[b*8+:8];
        if (write) value[(off+b)*8+:8] = result[b*8+:8];
      end
    end
  endcase
  chiplet_val[lno][base+:SectorBits] = value;
  return answer;
endfunction

// Build a request
function automatic fe_req_t make_req(int lno, xbar_op_e op, scope_e scope, bit sector);
  fe_req_t fe;
  int off;
  fe = '0;
  fe.req.op = op;
  fe.req.scope = scope;
  fe.req.addr = {lines[lno], sector, SectorOffsetW'(0)};
  for (int w = 0; w < SectorBits / 32; w++) fe.req.data[w*32+:32] = $urandom();
  for (int w = 0; w < SectorBytes / 32; w++) fe.req.mask[w*32+:32] = $urandom();
  if (op == OP_ATOMIC) begin
    fe.req.amo_op = amo_op_e'($urandom_range(9));
    fe.req.amo_size = amo_size_e'($urandom_range(1));
    off = (fe.req.amo_size == AMO_SIZE_64) ? 8 * rnd(0, 7) : 4 * rnd(0, 15);
    fe.req.addr[SectorOffsetW-1:0] = SectorOffsetW'(off);
    fe.req.scope = SCOPE_DEVICE;
    if (fe.req.amo_op == AMO_CAS && chance(50)) begin
      // Make the compare match the current value now and then
      for (int b = 0; b < 8; b++) begin
        fe.req.data[((off^32)+b)*8+:8] = chiplet_val[lno][(sector*SectorBytes+off+b)*8+:8];
      end
    end
  end
  fe.epoch = $urandom_range(1);
  return fe;
endfunction

function automatic fe_req_t make_random_req();
  int lno;
  int pick;
  xbar_op_e op;
  lno = rnd(0, NumLines - 1);
  pick = rnd(0, 99);
  op = (pick < atomic_share) ? OP_ATOMIC : (pick < atomic_share + store_share) ? OP_STORE : OP_LOAD;
  return make_req(lno, op, scope_e'($urandom_range(2)), $urandom_range(1));
endfunction

// ---------------------------------------------------------------------------------------------
// Sampled outputs; the models act on them right after the next rising edge

logic n_rsp_hs;
logic n_hold_hs;
logic n_preplay_hs;
logic n_pfwd_hs;
logic n_snp_hs;
logic n_drain_hs;
logic n_xreq_hs;
logic n_crsv_hs;
logic n_evq_rsv;
mshr_idx_t mmemerr_idx_q;

always @(negedge clk) begin
  n_rsp_hs = rsp_valid && rsp_ready;
  n_hold_hs = hold_valid && hold_ready;
  n_preplay_hs = preplay_valid && preplay_ready;
  n_pfwd_hs = pfwd_valid && pfwd_ready;
  n_snp_hs = snp_valid && snp_ready;
  n_drain_hs = drain_valid && drain_ready;
  n_xreq_hs = xreq_valid && xreq_ready;
  n_crsv_hs = crsv_valid && crsv_ready;
  n_evq_rsv = evq_rsv_valid;
  mmemerr_idx_q = mmemerr_idx;
  sample_outputs();
end

// Copies of the outputs of the cycle
typedef struct {
  logic rslot_rsv, rslot_cancel, prsp_valid;
  xbar_rsp_t prsp;
  logic park_valid;
  fe_req_t park;
  park_cause_e park_cause;
  mshr_idx_t park_mshr;
  logic presult_valid;
  logic [ParkIdxW-1:0] presult_slot;
  logic presult_served;
  park_cause_e presult_cause;
  mshr_idx_t presult_mshr;
  logic store_done_valid;
  logic crsv_cancel;
  slice_id_t crsv_cancel_dest;
  logic cpush_valid;
  rsp_pkt_t cpush;
  logic evq_cancel, evq_push_valid;
  rsp_pkt_t evq_push;
  logic malloc_valid;
  logic malloc_clean;
  line_t malloc_line;
  set_t malloc_set;
  way_t malloc_way;
  need_e malloc_need;
  logic malloc_escalate, malloc_target_valid;
  mshr_target_t malloc_target;
  mshr_idx_t mfree_idx;
  logic mtgt_valid;
  mshr_idx_t mtgt_idx;
  mshr_target_t mtgt;
  logic mneed_write_valid;
  mshr_idx_t mneed_write_idx;
  logic mstate_valid;
  mshr_idx_t mstate_idx;
  tag_entry_t mstate;
  logic mmemwait_valid, mmemdone_valid, mmemerr_valid;
  logic mhold_done_valid;
  mshr_idx_t mhold_done_idx;
  logic [TargetIdxW-1:0] mhold_done_slot;
  logic mhold_done_served;
  logic pkick_valid;
  line_t pkick_line;
  logic wrd_valid;
  wcb_idx_t wrd_idx;
  logic wmerge_valid;
  wcb_idx_t wmerge_idx;
  logic wmerge_alloc;
  line_t wmerge_line;
  logic wmerge_sector;
  sector_mask_t wmerge_mask;
  logic wmerge_device;
  xbar_id_t wmerge_id;
  sector_data_t wmerge_data;
  logic wfree_valid;
  wcb_idx_t wfree_idx;
  logic wwait_valid;
  wcb_idx_t wwait_idx;
  logic wdiscard_valid;
  wcb_idx_t wdiscard_idx;
  logic dtag_wr_valid;
  set_t dtag_wr_set;
  way_t dtag_wr_way;
  dup_tag_t dtag_wr;
  err_event_t proto_err;
  logic mlkp_valid;
  line_t mlkp_line;
  set_t mlkp_set;
  logic wlkp_valid;
  line_t wlkp_line;
  logic plkp_valid;
  line_t plkp_line;
  logic pklkp_valid;
  line_t pklkp_line;
  logic read_miss;
  logic read_hit;
} outs_t;

outs_t s;

task automatic sample_outputs();
  s.rslot_rsv = rslot_rsv;
  s.rslot_cancel = rslot_cancel;
  s.prsp_valid = prsp_valid;
  s.prsp = prsp;
  s.park_valid = park_valid;
  s.park = park;
  s.park_cause = park_cause;
  s.park_mshr = park_mshr;
  s.presult_valid = presult_valid;
  s.presult_slot = presult_slot;
  s.presult_served = presult_served;
  s.presult_cause = presult_cause;
  s.presult_mshr = presult_mshr;
  s.store_done_valid = store_done_valid;
  s.crsv_cancel = crsv_cancel;
  s.crsv_cancel_dest = crsv_cancel_dest;
  s.cpush_valid = cpush_valid;
  s.cpush = cpush;
  s.evq_cancel = evq_cancel;
  s.evq_push_valid = evq_push_valid;
  s.evq_push = evq_push;
  s.malloc_valid = malloc_valid;
  s.malloc_clean = malloc_clean;
  s.malloc_line = malloc_line;
  s.malloc_set = malloc_set;
  s.malloc_way = malloc_way;
  s.malloc_need = malloc_need;
  s.malloc_escalate = malloc_escalate;
  s.malloc_target_valid = malloc_target_valid;
  s.malloc_target = malloc_target;
  s.mfree_idx = mfree_idx;
  s.mtgt_valid = mtgt_valid;
  s.mtgt_idx = mtgt_idx;
  s.mtgt = mtgt;
  s.mneed_write_valid = mneed_write_valid;
  s.mneed_write_idx = mneed_write_idx;
  s.mstate_valid = mstate_valid;
  s.mstate_idx = mstate_idx;
  s.mstate = mstate;
  s.mmemwait_valid = mmemwait_valid;
  s.mmemdone_valid = mmemdone_valid;
  s.mmemerr_valid = mmemerr_valid;
  s.mhold_done_valid = mhold_done_valid;
  s.mhold_done_idx = mhold_done_idx;
  s.mhold_done_slot = mhold_done_slot;
  s.mhold_done_served = mhold_done_served;
  s.pkick_valid = pkick_valid;
  s.pkick_line = pkick_line;
  s.wrd_valid = wrd_valid;
  s.wrd_idx = wrd_idx;
  s.wmerge_valid = wmerge_valid;
  s.wmerge_idx = wmerge_idx;
  s.wmerge_alloc = wmerge_alloc;
  s.wmerge_line = wmerge_line;
  s.wmerge_sector = wmerge_sector;
  s.wmerge_mask = wmerge_mask;
  s.wmerge_device = wmerge_device;
  s.wmerge_id = wmerge_id;
  s.wmerge_data = wmerge_data;
  s.wfree_valid = wfree_valid;
  s.wfree_idx = wfree_idx;
  s.wwait_valid = wwait_valid;
  s.wwait_idx = wwait_idx;
  s.wdiscard_valid = wdiscard_valid;
  s.wdiscard_idx = wdiscard_idx;
  s.dtag_wr_valid = dtag_wr_valid;
  s.dtag_wr_set = dtag_wr_set;
  s.dtag_wr_way = dtag_wr_way;
  s.dtag_wr = dtag_wr;
  s.proto_err = proto_err;
  s.mlkp_valid = mlkp_valid;
  s.mlkp_line = mlkp_line;
  s.mlkp_set = mlkp_set;
  s.wlkp_valid = wlkp_valid;
  s.wlkp_line = wlkp_line;
  s.plkp_valid = plkp_valid;
  s.plkp_line = plkp_line;
  s.pklkp_valid = pklkp_valid;
  s.pklkp_line = pklkp_line;
  s.read_miss = read_miss;
  s.read_hit = events.read_hit;
endtask

task automatic fail(string msg);
  errors++;
  $display("ERROR %0t cycle %0d: %s", $time, now, msg);
  if (errors > 20) begin
    $display("TEST FAILED: too many errors");
    $finish;
  end
endtask

// ---------------------------------------------------------------------------------------------
// Front end model: request queue, response slots, parked requests

int rs_reserved;
int rs_queued;
bit rslot_block;
bit xreq_block;
bit pk_valid[ParkEntries];
fe_req_t pk_fe[ParkEntries];
park_cause_e pk_cause[ParkEntries];
mshr_idx_t pk_mshr[ParkEntries];
longint pk_age[ParkEntries];
bit pk_inflight[ParkEntries];
bit pk_hold[ParkEntries];
park_cause_e pk_issue_cause[ParkEntries];
bit replay_block;
bit block_after_stay;
bit hold_round;
int round_gap;
bit replay_staged;
longint replay_offer_at;
bit park_rslot_block;
int loads_accepted;
int loads_counted;
longint pk_since[ParkEntries];
longint park_seq;
int pk_count;

function automatic int pk_find_line(line_t line);
  for (int i = 0; i < ParkEntries; i++) begin
    if (pk_valid[i] && addr_line(pk_fe[i].req.addr) == line) return i;
  end
  return -1;
endfunction

task automatic fe_response(xbar_rsp_t r, bit from_wcb);
  pend_t p;
  if (!pend.exists(int'(r.id))) begin
    fail($sformatf("response for id %0d that is not outstanding", r.id));
    return;
  end
  p = pend[int'(r.id)];
  if (r.op != p.fe.req.op) fail($sformatf("id %0d answered as op %0d", r.id, r.op));
  if (r.error != error_ok.exists(int'(r.id))) begin
    fail($sformatf("id %0d answered with error %0d", r.id, r.error));
  end
  if (p.device_store != from_wcb) begin
    fail($sformatf("id %0d store ack from the wrong place (device %0d)", r.id, p.device_store));
  end
  if ((p.fe.req.op != OP_STORE) && !r.error && (r.data !== p.want)) begin
    fail($sformatf("id %0d op %0d line %0d data mismatch", r.id, p.fe.req.op, p.lno));
  end
  if ((p.fe.req.op == OP_STORE || r.error) && (r.data != '0)) fail("ack or error carries data");
  lat[int'(r.id)] = int'(now - p.born);
  pend.delete(int'(r.id));
  id_used[int'(r.id)] = 0;
  answered++;
endtask

// ---------------------------------------------------------------------------------------------
// MSHR file model

bit m_valid[NumMshrs];
line_t m_line[NumMshrs];
set_t m_set[NumMshrs];
way_t m_way[NumMshrs];
need_e m_need[NumMshrs];
mshr_target_t m_tgt[NumMshrs][$];
bit m_served[NumMshrs][$];
tag_entry_t m_state[NumMshrs];
int m_phase[NumMshrs];
int m_passes[NumMshrs];
int m_hpark[NumMshrs];
bit m_hpark_busy[NumMshrs];
longint m_retry_at[NumMshrs];
bit m_memwait[NumMshrs];
int m_count;
longint m_retire_at[NumMshrs];
longint drain_line_at;
bit h_inflight;
int h_mshr;
hold_kind_e h_kind;
int h_slot;
longint deliver_at[$];
line_t deliver_line[$];

function automatic int mshr_find(line_t line);
  for (int i = 0; i < NumMshrs; i++) begin
    if (m_valid[i] && m_line[i] == line) return i;
  end
  return -1;
endfunction

function automatic bit satisfied(int idx);
  tag_entry_t st;
  st = m_state[idx];
  if (m_need[idx] == NEED_READ) return (st.tokens != '0) && st.data_valid;
  return (int'(st.tokens) == Tokens) && st.data_valid;
endfunction

task automatic schedule_delivery(line_t line);
  deliver_at.push_back(now + rnd(deliver_min, deliver_max));
  deliver_line.push_back(line);
endtask

task automatic mshr_retire(int idx);
  m_valid[idx] = 0;
  m_count--;
  m_tgt[idx].delete();
  m_served[idx].delete();
endtask

function automatic bit all_served(int idx);
  foreach (m_served[idx][i]) if (!m_served[idx][i]) return 0;
  return 1;
endfunction

// ---------------------------------------------------------------------------------------------
// Write-combining buffer model

bit w_valid[WcbEntries];
line_t w_line[WcbEntries];
line_mask_t w_mask[WcbEntries];
line_data_t w_data[WcbEntries];
int w_acks[WcbEntries][$];
longint w_wait_until[WcbEntries];
longint w_cool[WcbEntries];
bit wm_pending;
wcb_idx_t wm_idx;
logic wm_sector;
sector_mask_t wm_mask;

function automatic int wcb_find(line_t line);
  for (int i = 0; i < WcbEntries; i++) begin
    if (w_valid[i] && w_line[i] == line) return i;
  end
  return -1;
endfunction

// ---------------------------------------------------------------------------------------------
// Ring, snoop and persistent table models

rsp_pkt_t rq[$];
longint rq_at[$];
ring_req_msg_t sq[$];
pfwd_t fq[$];
int crsv_held;
int evq_held;
ring_req_msg_t snp_pending[$];
longint snp_pending_at[$];
longint pfwd_at[$];
bit pers_on;
int pers_lno;
longint pers_end;
dup_tag_t shadow[Sets][Ways];

task automatic send_tokens(int lno, int count, bit owner, bit with_data, bit memory);
  rsp_pkt_t pkt;
  pkt = '0;
  pkt.hdr.kind = RSP_TOK;
  pkt.hdr.dest = SelfId;
  pkt.hdr.agent = AGENT_CACHE;
  pkt.hdr.src = slice_id_t'(rnd(2, NumSlices - 1));
  pkt.hdr.line = lines[lno];
  pkt.hdr.count = token_cnt_t'(count);
  pkt.hdr.owner = owner;
  pkt.hdr.has_data = with_data;
  pkt.hdr.memory = memory;
  pkt.hdr.first_sector = $urandom_range(1);
  if (with_data) pkt.data = glob[lno];
  if (owner && !out_own[lno]) fail("outside world sends an owner it does not hold");
  if (count > out_tok[lno]) fail("outside world sends tokens it does not hold");
  out_tok[lno] -= count;
  if (owner) out_own[lno] = 0;
  in_flight_tok[lno] += count;
  rq.push_back(pkt);
  rq_at.push_back(now + rnd(1, 6));
endtask

task automatic send_kind(int lno, ring_rsp_kind_e kind);
  rsp_pkt_t pkt;
  pkt = '0;
  pkt.hdr.kind = kind;
  pkt.hdr.dest = SelfId;
  pkt.hdr.src = home_slice(lines[lno]);
  pkt.hdr.line = lines[lno];
  pkt.hdr.memory = 1'b1;
  rq.push_back(pkt);
  rq_at.push_back(now + 1);
endtask

// Tokens the slice receives from outside, as memory or another cache would send them
task automatic deliver(line_t line);
  int lno;
  int idx;
  int count;
  bit owner;
  lno = line_no(line);
  idx = mshr_find(line);
  if (idx < 0 || m_phase[idx] != PhaseWait) return;
  if (pers_on && pers_lno == lno) begin
    schedule_delivery(line);
    return;
  end
  if (out_tok[lno] == 0) begin
    send_kind(lno, RSP_MEMDONE);
    return;
  end
  if (chance(20)) send_kind(lno, RSP_MEMWAIT);
  if (force_error) begin
    rsp_pkt_t pkt;
    pkt = '0;
    pkt.hdr.kind = RSP_TOK;
    pkt.hdr.dest = SelfId;
    pkt.hdr.src = home_slice(lines[lno]);
    pkt.hdr.line = lines[lno];
    pkt.hdr.memory = 1'b1;
    pkt.hdr.error = 1'b1;
    rq.push_back(pkt);
    rq_at.push_back(now + 1);
    return;
  end else if (force_partial) begin
    count = 1;
  end else if (m_need[idx] == NEED_WRITE || force_all || chance(40)) begin
    count = out_tok[lno];
  end else begin
    count = rnd(1, out_tok[lno]);
  end
  owner = out_own[lno] && !force_partial && (count == out_tok[lno] || chance(50));
  send_tokens(lno, count, owner, out_own[lno], 1'b0);
endtask

// Token message leaving the slice
task automatic take_tokens(rsp_pkt_t pkt, bit home);
  int lno;
  lno = line_no(pkt.hdr.line);
  if (lno < 0) begin
    fail("token message for an unknown line");
    return;
  end
  if (pkt.hdr.kind != RSP_TOK || pkt.hdr.src != SelfId) fail("bad token message header");
  if (pkt.hdr.count == '0) fail("token message without tokens");
  if (home && (pkt.hdr.dest != home_slice(pkt.hdr.line) || pkt.hdr.agent != AGENT_HOME)) begin
    fail("eviction not addressed to the home agent");
  end
  if (!home && pkt.hdr.agent != AGENT_CACHE) fail("cache reply not addressed to a cache");
  if (pkt.hdr.owner && out_own[lno]) fail("slice sends an owner token it cannot hold");
  if (pkt.hdr.owner && !pkt.hdr.has_data) begin
    fail("owner token leaves without data");
  end
  if (pkt.hdr.dirty && !pkt.hdr.owner) fail("dirty flag without the owner");
  if (home) begin
    n_evict++;
    if (pkt.hdr.has_data) n_writeback++;
  end
  out_tok[lno] += int'(pkt.hdr.count);
  if (out_tok[lno] + in_flight_tok[lno] > Tokens)
    fail($sformatf("line %0d has more than T tokens", lno));
  if (pkt.hdr.owner) begin
    out_own[lno] = 1;
    if (!pkt.hdr.dirty && pkt.data !== glob[lno]) fail("clean owner data differs from memory");
    if (pkt.hdr.has_data) glob[lno] = pkt.data;
  end
endtask

// ---------------------------------------------------------------------------------------------
// Per-cycle model step, right after each rising edge

logic lk1_valid;
line_t lk1_line;
set_t lk1_set;
logic lk2_valid;
line_t lk2_line;
set_t lk2_set;
bit first_offered;
bit first_taken;
int first_offered_idx;
bit last_prsp_valid;
xbar_id_t last_prsp_id;
line_t wl1_line;
line_t wl2_line;
line_t pl1_line;
line_t pl2_line;
line_t pk1_line;
line_t pk2_line;
bit pk1_replay;
bit pk2_replay;
int pk1_slot;
int pk2_slot;
bit force_partial;
bit force_all;
bit traffic_on;
bit force_error;
bit error_ok[int];
bit m_err[NumMshrs];
int memerrs;
int n_evict;
int n_writeback;
int n_snoop_reply;
int n_pfwd_reply;
int n_pkick;
int discards;
int hold_gap;
longint hold_next_at;
int drain_delay;
int resp_slots;
int hold_merges;
int lat[int];
longint born_at[int];
bit hold_rslot_block;
int bypass_ids[$];
longint hold_shown;
longint snp_shown;
int max_hold_wait;
int max_snp_wait;
int id_used[256];

bit verbose;

task automatic trace();
  if (!verbose) return;
  if (s.park_valid)
    $display("%0d park id %0d cause %0d mshr %0d", now, s.park.req.id, s.park_cause, s.park_mshr);
  if (s.presult_valid)
    $display(
        "%0d presult slot %0d served %0d cause %0d",
        now,
        s.presult_slot,
        s.presult_served,
        s.presult_cause
    );
  if (s.malloc_valid)
    $display(
        "%0d malloc idx %0d line %0h need %0d esc %0d tgt %0d",
        now,
        s.mfree_idx,
        s.malloc_line,
        s.malloc_need,
        s.malloc_escalate,
        s.malloc_target_valid
    );
  if (s.mtgt_valid) $display("%0d mtgt idx %0d", now, s.mtgt_idx);
  if (s.mneed_write_valid) $display("%0d need idx %0d", now, s.mneed_write_idx);
  if (s.mstate_valid)
    $display(
        "%0d mstate idx %0d tok %0d own %0d dv %0d",
        now,
        s.mstate_idx,
        s.mstate.tokens,
        s.mstate.owner,
        s.mstate.data_valid
    );
  if (s.mhold_done_valid)
    $display(
        "%0d hold done idx %0d slot %0d served %0d",
        now,
        s.mhold_done_idx,
        s.mhold_done_slot,
        s.mhold_done_served
    );
  if (n_hold_hs) $display("%0d hold op kind %0d idx %0d", now, hold.kind, hold.idx);
  if (n_preplay_hs)
    $display(
        "%0d replay slot %0d hold %0d op %0d", now, preplay_slot, preplay_hold, preplay.req.op
    );
  if (n_xreq_hs)
    $display(
        "%0d xreq id %0d op %0d line %0h", now, xreq.req.id, xreq.req.op, addr_line(xreq.req.addr)
    );
  if (s.prsp_valid) $display("%0d prsp id %0d", now, s.prsp.id);
  if (n_pfwd_hs) $display("%0d pfwd line %0h", now, pfwd.line);
  if (n_snp_hs)
    $display("%0d snoop line %0h from %0d kind %0d", now, snp.line, snp.requester, snp.kind);
  if (s.cpush_valid)
    $display(
        "%0d cpush line %0h to %0d count %0d",
        now,
        s.cpush.hdr.line,
        s.cpush.hdr.dest,
        s.cpush.hdr.count
    );
  if (n_rsp_hs)
    $display(
        "%0d rsp kind %0d count %0d owner %0d data %0d",
        now,
        rsp.hdr.kind,
        rsp.hdr.count,
        rsp.hdr.owner,
        rsp.hdr.has_data
    );
endtask

function automatic bit pfwd_due(longint at);
  foreach (pfwd_at[i]) if (pfwd_at[i] == at) return 1;
  return 0;
endfunction

task automatic handle_outputs();
  int lno;
  int idx;
  int slot;
  pend_t p;
  rsp_pkt_t pkt;

  // Handshakes of the sources
  if (n_xreq_hs) begin
    lno = line_no(addr_line(xreq.req.addr));
    p.fe = xreq;
    p.lno = lno;
    p.device_store = (xreq.req.op == OP_STORE) && (xreq.req.scope == SCOPE_DEVICE);
    p.born = now;
    p.want = accept_req(xreq, lno);
    pend[int'(xreq.req.id)] = p;
    born_at[int'(xreq.req.id)] = now;
    if (xreq.req.op == OP_LOAD) loads_accepted++;
    void'(gen_q.pop_front());
    issued++;
  end
  if (n_preplay_hs) begin
    pk_inflight[preplay_slot] = 1;
    pk_issue_cause[preplay_slot] = preplay_cause;
  end
  if (n_rsp_hs) begin
    pkt = rq.pop_front();
    void'(rq_at.pop_front());
    if (pkt.hdr.kind == RSP_TOK) in_flight_tok[line_no(pkt.hdr.line)] -= int'(pkt.hdr.count);
  end
  if (n_hold_hs) begin
    h_inflight = (h_kind == HOLD_TARGET);
    if (h_kind == HOLD_DRAIN) begin
      drain_line_at = now;
      m_retire_at[h_mshr] = now + 4;
    end
    if (int'(now - hold_shown) > max_hold_wait) max_hold_wait = int'(now - hold_shown);
  end
  if (n_pfwd_hs) begin
    void'(fq.pop_front());
    pfwd_at.push_back(now);
  end
  if (n_snp_hs) begin
    snp_pending.push_back(sq.pop_front());
    snp_pending_at.push_back(now);
    if (int'(now - snp_shown) > max_snp_wait) max_snp_wait = int'(now - snp_shown);
  end
  if (n_drain_hs) w_cool[drain_idx] = now + 12;

  // Response slots and responses
  if (s.rslot_rsv) rs_reserved++;
  if (s.prsp_valid) begin
    rs_reserved--;
    rs_queued++;
    fe_response(s.prsp, 1'b0);
  end
  if (s.rslot_cancel) rs_reserved--;
  if (rs_reserved < 0) fail("response slot returned twice");
  if (s.store_done_valid) store_dones++;
  if (s.store_done_valid != s.wmerge_valid) fail("store completion apart from its merge at P2");

  // Parking
  if (s.park_valid) begin
    slot = -1;
    for (int i = ParkEntries - 1; i >= 0; i--) if (!pk_valid[i]) slot = i;
    if (slot < 0) begin
      fail("park list overflow");
    end else begin
      pk_valid[slot] = 1;
      pk_fe[slot] = s.park;
      pk_cause[slot] = s.park_cause;
      pk_mshr[slot] = s.park_mshr;
      pk_age[slot] = park_seq++;
      pk_inflight[slot] = 0;
      pk_since[slot] = now;
      pk_count++;
      if (s.park_cause == PARK_ON_MSHR && mshr_find(
              addr_line(s.park.req.addr)
          ) != int'(s.park_mshr)) begin
        fail("park on an MSHR that does not hold the line");
      end
    end
  end
  // Every accepted load is counted once, as a hit, a miss or a join
  if (s.read_hit) loads_counted++;
  if (s.read_miss) loads_counted++;
  if (s.mtgt_valid && s.mtgt.op == OP_LOAD) loads_counted++;

  if (s.presult_valid) begin
    slot = int'(s.presult_slot);
    if (!pk_valid[slot] || !pk_inflight[slot]) fail("result for a parked request not replayed");
    // Requests of one line are performed in the order they were accepted
    for (int j = 0; j < ParkEntries; j++) begin
      if (s.presult_served && j != slot && pk_valid[j] && pk_age[j] < pk_age[slot] &&
          addr_line(pk_fe[j].req.addr) == addr_line(pk_fe[slot].req.addr)) begin
        fail($sformatf("replay id %0d performed ahead of older parked id %0d of its line",
                       pk_fe[slot].req.id, pk_fe[j].req.id));
      end
    end
    // A served replay names an MSHR exactly when it joined or allocated one
    if (s.presult_served) begin
      if (s.malloc_valid || s.mtgt_valid) begin
        if (s.presult_cause != PARK_ON_MSHR) fail("replay served into an MSHR does not name it");
        else if (s.presult_mshr != (s.malloc_valid ? s.mfree_idx : s.mtgt_idx))
          fail("replay served into an MSHR names another one");
      end else if (s.presult_cause != PARK_ANY_MSHR) begin
        fail($sformatf("replay served without an MSHR reports cause %0d", s.presult_cause));
      end
    end
    pk_inflight[slot] = 0;
    if (s.presult_served) begin
      pk_valid[slot] = 0;
      pk_count--;
    end else begin
      pk_cause[slot] = s.presult_cause;
      pk_mshr[slot]  = s.presult_mshr;
      pk_since[slot] = now;
      if (block_after_stay) replay_block = 1;
    end
  end

  // Cache replies and evictions
  if (n_crsv_hs) crsv_held++;
  if (s.cpush_valid) begin
    crsv_held--;
    take_tokens(s.cpush, 1'b0);
    idx = -1;
    foreach (snp_pending[i]) begin
      if (snp_pending_at[i] == now - ReplyStage) idx = i;
    end
    if (idx >= 0) begin
      if (snp_pending[idx].line != s.cpush.hdr.line || snp_pending[idx].requester != s.cpush.hdr.dest) begin
        fail("snoop reply for another line or requester");
      end
      if (snp_pending[idx].kind == REQ_GETS && !((int'(s.cpush.hdr.count) == Tokens &&
            s.cpush.hdr.owner && s.cpush.hdr.dirty && s.cpush.hdr.has_data) ||
            (s.cpush.hdr.count == 1 && s.cpush.hdr.has_data))) begin
        fail("GETS reply breaks the transient policy");
      end
      if (s.cpush.hdr.first_sector != snp_pending[idx].sector)
        fail("reply not requested half first");
      n_snoop_reply++;
    end else if (!(pfwd_due(now - ReplyStage) && s.cpush.hdr.dest == slice_id_t'(5))) begin
      fail("cache reply that no snoop or forward asked for");
    end else begin
      n_pfwd_reply++;
    end
  end
  while (snp_pending_at.size() > 0 && snp_pending_at[0] <= now - ReplyStage) begin
    void'(snp_pending.pop_front());
    void'(snp_pending_at.pop_front());
  end
  while (pfwd_at.size() > 0 && pfwd_at[0] < now - ReplyStage) void'(pfwd_at.pop_front());
  if (s.crsv_cancel) begin
    crsv_held--;
  end
  if (crsv_held < 0) fail("cache reply credit returned twice");
  if (n_evq_rsv && evq_rsv_ready) evq_held++;
  if (s.evq_push_valid) begin
    evq_held--;
    take_tokens(s.evq_push, 1'b1);
  end
  if (s.evq_cancel) evq_held--;
  if (evq_held < 0) fail("eviction slot returned twice");

  // MSHR file updates at P2; a clean miss is a new crossbar load that found no line, MSHR or
  // parked request, and allocates without escalation
  if (s.malloc_clean) begin
    clean_misses++;
    if (!s.malloc_valid || s.malloc_escalate || s.malloc_need != NEED_READ ||
        mshr_find(s.malloc_line) >= 0 || pk_find_line(s.malloc_line) >= 0)
      fail("clean miss that is not a plain allocation");
  end
  if (s.malloc_valid) begin
    idx = int'(s.mfree_idx);
    if (m_valid[idx]) fail("allocation of a busy MSHR");
    if (mshr_find(s.malloc_line) >= 0) fail("second MSHR for one line");
    for (int i = 0; i < NumMshrs; i++) begin
      if (m_valid[i] && m_set[i] == s.malloc_set && m_way[i] == s.malloc_way)
        fail("way held by an MSHR reused");
    end
    m_valid[idx] = 1;
    m_line[idx]  = s.malloc_line;
    m_set[idx]   = s.malloc_set;
    m_way[idx]   = s.malloc_way;
    m_need[idx]  = s.malloc_need;
    m_tgt[idx].delete();
    m_served[idx].delete();
    if (s.malloc_target_valid) begin
      m_tgt[idx].push_back(s.malloc_target);
      m_served[idx].push_back(0);
    end
    m_state[idx] = '0;
    m_err[idx] = 0;
    m_retire_at[idx] = 0;
    m_phase[idx] = PhaseWait;
    m_passes[idx] = 0;
    m_retry_at[idx] = 0;
    m_count++;
    // Only a replay that had parked on an MSHR, now retired, escalates its new MSHR
    if (s.malloc_escalate != (s.presult_valid && pk_issue_cause[s.presult_slot] == PARK_ON_MSHR)) begin
      fail($sformatf(
           "allocation escalate %0d for a %s with cause %0d",
           s.malloc_escalate,
           s.presult_valid ? "replay" : "new operation",
           pk_issue_cause[s.presult_slot]
           ));
    end
    if (s.malloc_escalate) begin
      escalations++;
      escalated_lines.push_back(s.malloc_line);
    end
    schedule_delivery(s.malloc_line);
  end
  if (s.mtgt_valid) begin
    idx = int'(s.mtgt_idx);
    if (!m_valid[idx]) fail("target for a free MSHR");
    if (m_tgt[idx].size() >= TargetsPerMshr) fail("target list overflow");
    m_tgt[idx].push_back(s.mtgt);
    m_served[idx].push_back(0);
  end
  if (s.mneed_write_valid) begin
    idx = int'(s.mneed_write_idx);
    if (!m_valid[idx]) fail("need raised on a free MSHR");
    need_raises.push_back(idx);
    if (m_need[idx] == NEED_READ && m_phase[idx] == PhaseWait) schedule_delivery(m_line[idx]);
    m_need[idx] = NEED_WRITE;
  end

  // Hold results at P2, or the fill bypass at P3, a cycle after its answer
  if (s.mhold_done_valid) begin
    idx = int'(s.mhold_done_idx);
    if (h_inflight && idx == h_mshr) begin
      h_inflight   = 0;
      hold_next_at = now + hold_gap;
      if (h_kind == HOLD_TARGET) begin
        if (s.mhold_done_slot != TargetIdxW'(h_slot)) fail("hold result for the wrong slot");
        if (s.mhold_done_served) m_served[idx][h_slot] = 1;
        else hold_unserved++;
      end
    end else begin
      if (!m_valid[idx] || s.mhold_done_slot != '0 || !s.mhold_done_served || m_served[idx].size() == 0 ||
            m_served[idx][0]) begin
        fail("fill bypass reported for no pending first target");
      end else begin
        m_served[idx][0] = 1;
        // The fill answers its first target at P2, the cycle before it reports it
        if (!last_prsp_valid || last_prsp_id != m_tgt[idx][0].id) fail("fill bypass not answered at P2");
        bypasses++;
        bypass_ids.push_back(int'(m_tgt[idx][0].id));
      end
    end
  end

  // MSHR state at P3
  if (s.mstate_valid) begin
    idx = int'(s.mstate_idx);
    if (!m_valid[idx]) begin
      fail("state for a free MSHR");
    end else begin
      if (s.mstate.tag != line_tag(m_line[idx]) && s.mstate.tokens != '0)
        fail("MSHR state for another line");
      m_state[idx] = s.mstate;
      if (m_phase[idx] == PhaseWait && satisfied(idx)) begin
        m_phase[idx]  = PhaseTargets;
        m_passes[idx] = 0;
        if (hold_rslot_block) rslot_block = 1;
      end else if (m_phase[idx] == PhaseWait && !satisfied(idx)) begin
        // Keep asking while the need is not met
      end
    end
  end
  if (s.mmemerr_valid) begin
    idx = int'(s.mstate_idx);
    if (!force_error || !m_valid[int'(mmemerr_idx_q)]) begin
      fail("unexpected memory error event");
    end else begin
      idx = int'(mmemerr_idx_q);
      m_err[idx] = 1;
      memerrs++;
      if (m_phase[idx] == PhaseWait) begin
        m_phase[idx]  = PhaseTargets;
        m_passes[idx] = 0;
      end
    end
  end
  if (s.pkick_valid) n_pkick++;
  if (s.pkick_valid && pers_on && s.pkick_line == lines[pers_lno]) begin
    fq.push_back('{line: lines[pers_lno], winner: slice_id_t'(5)});
  end

  // Write-combining buffer: merge data of the merge one cycle back, reads, new merges
  if (wm_pending) begin
    for (int b = 0; b < SectorBytes; b++) begin
      if (wm_mask[b]) w_data[wm_idx][(wm_sector*SectorBytes+b)*8+:8] = s.wmerge_data[b*8+:8];
    end
    if (s.wrd_valid && s.wrd_idx == wm_idx)
      fail("buffer read in the cycle its merge data is written");
    wm_pending = 0;
  end
  if (s.wrd_valid) begin
    if (!w_valid[s.wrd_idx]) fail("read of a free buffer entry");
    wrd_data = w_data[s.wrd_idx];
  end else begin
    wrd_data = 'x;
  end
  if (s.wmerge_valid) begin
    idx = int'(s.wmerge_idx);
    if (s.wmerge_alloc) begin
      if (w_valid[idx] || wcb_find(s.wmerge_line) >= 0) fail("buffer allocation over a live entry");
      w_valid[idx] = 1;
      w_line[idx]  = s.wmerge_line;
      w_mask[idx]  = '0;
      w_acks[idx].delete();
      w_wait_until[idx] = 0;
      w_cool[idx] = now + ((drain_delay > 0) ? drain_delay : rnd(4, 40));
    end else if (!w_valid[idx] || w_line[idx] != s.wmerge_line) begin
      fail("merge into the wrong buffer entry");
    end
    for (int b = 0; b < SectorBytes; b++) begin
      if (s.wmerge_mask[b]) w_mask[idx][s.wmerge_sector*SectorBytes+b] = 1'b1;
    end
    if (s.wmerge_device) begin
      if (w_acks[idx].size() >= AckMax) fail("device ack list overflow");
      w_acks[idx].push_back(int'(s.wmerge_id));
    end
    merged_stores++;
    if (mshr_find(s.wmerge_line) >= 0 && m_phase[mshr_find(s.wmerge_line)] == PhasePark)
      hold_merges++;
    wm_pending = 1;
    wm_idx = s.wmerge_idx;
    wm_sector = s.wmerge_sector;
    wm_mask = s.wmerge_mask;
  end
  if (s.wfree_valid) begin
    idx = int'(s.wfree_idx);
    if (!w_valid[idx]) fail("free of a free buffer entry");
    // The free comes at P2 with the read of the entry, so later lookups already miss it
    if (!(s.wrd_valid && s.wrd_idx == s.wfree_idx)) fail("buffer entry freed apart from its read");
    if (now - drain_line_at <= 4) hold_drains++;
    foreach (w_acks[idx][i]) begin
      xbar_rsp_t ack;
      ack = '0;
      ack.id = xbar_id_t'(w_acks[idx][i]);
      ack.op = OP_STORE;
      fe_response(ack, 1'b1);
    end
    w_valid[idx] = 0;
  end
  if (s.wwait_valid) w_wait_until[s.wwait_idx] = now + 100;
  if (s.wdiscard_valid) begin
    idx = int'(s.wdiscard_idx);
    if (!force_error || !w_valid[idx]) begin
      fail("unexpected buffer discard");
    end else begin
      foreach (w_acks[idx][i]) begin
        xbar_rsp_t ack;
        ack = '0;
        ack.id = xbar_id_t'(w_acks[idx][i]);
        ack.op = OP_STORE;
        ack.error = 1'b1;
        fe_response(ack, 1'b1);
      end
      w_valid[idx] = 0;
      discards++;
    end
  end

  // Duplicate tags and errors
  if (s.dtag_wr_valid) shadow[s.dtag_wr_set][s.dtag_wr_way] = s.dtag_wr;
  if (s.proto_err.valid) fail($sformatf("protocol error %0d", s.proto_err.kind));
  last_prsp_valid = s.prsp_valid;
  last_prsp_id = s.prsp.id;
endtask

// Timed events of the outside world and the unit models
task automatic run_events();
  int lno;
  int idx;

  // Deliveries due
  for (int i = 0; i < deliver_at.size(); i++) begin
    if (deliver_at[i] <= now) begin
      line_t line;
      line = deliver_line[i];
      deliver_at.delete(i);
      deliver_line.delete(i);
      i--;
      deliver(line);
    end
  end

  // Crossbar takes responses
  if (rs_queued > 0 && chance(xbar_ready_rate)) rs_queued--;

  // New requests
  if (traffic_on && issued + gen_q.size() < num_reqs && gen_q.size() < 4 && pend.size() < 40 &&
        chance(
          req_rate
      )) begin
    gen_push(make_random_req());
  end

  // Snoops from other slices
  if (traffic_on && chance(snoop_rate) && sq.size() < 4) begin
    ring_req_msg_t msg;
    msg = '0;
    msg.kind = chance(50) ? REQ_GETS : REQ_GETX;
    msg.line = lines[rnd(0, NumLines-1)];
    msg.requester = slice_id_t'(chance(50) ? 0 : rnd(2, NumSlices - 1));
    msg.sector = $urandom_range(1);
    sq.push_back(msg);
  end

  // Tokens that arrive with no MSHR waiting
  if (traffic_on && chance(stray_rate)) begin
    lno = rnd(0, NumLines - 1);
    if (mshr_find(lines[lno]) < 0 && out_tok[lno] >= 2) send_tokens(lno, 1, 1'b0, 1'b0, 1'b0);
  end

  // Persistent episodes for another slice
  if (traffic_on && !pers_on && chance(pers_rate)) begin
    pers_on = 1;
    pers_lno = rnd(0, NumLines - 1);
    pers_end = now + 300;
    pt_entries[5] = '{valid: 1'b1, line: lines[pers_lno], marked: 1'b0};
    fq.push_back('{line: lines[pers_lno], winner: slice_id_t'(5)});
  end else if (pers_on && now >= pers_end) begin
    pers_on = 0;
    pt_entries[5] = '0;
  end

  // MSHR hold replays, one at a time
  if (!hold_valid && !h_inflight && now >= hold_next_at) begin
    for (int k = 0; k < NumMshrs && !hold_valid; k++) begin
      idx = k;
      if (!m_valid[idx]) continue;
      if (m_phase[idx] == PhaseWait && m_retry_at[idx] != 0 && now >= m_retry_at[idx]) begin
        m_retry_at[idx] = 0;
        issue_hold(idx, HOLD_RETRY, 0);
        schedule_delivery(m_line[idx]);
      end else if (m_phase[idx] == PhaseTargets) begin
        if (m_passes[idx] >= HoldPasses) begin
          end_hold(idx);
        end else if (all_served(idx)) begin
          m_phase[idx] = PhasePark;
          m_hpark[idx] = 0;
          if (park_rslot_block) rslot_block = 1;
        end else begin
          for (int t = 0; t < m_served[idx].size(); t++) begin
            if (!m_served[idx][t] && !hold_valid) issue_hold(idx, HOLD_TARGET, t);
          end
        end
      end else if (m_phase[idx] == PhaseDrain && m_retire_at[idx] == 0) begin
        if (wcb_find(m_line[idx]) < 0) begin
          mshr_retire(idx);
        end else begin
          issue_hold(idx, HOLD_DRAIN, 0);
        end
      end
    end
  end

  // A hold ends a few cycles after its drain pass
  for (int k = 0; k < NumMshrs; k++) begin
    if (m_valid[k] && m_retire_at[k] != 0 && now >= m_retire_at[k]) begin
      m_retire_at[k] = 0;
      if (m_phase[k] == PhaseDrain) mshr_retire(k);
    end
  end

  // Parked requests of a hold are done when none is left to try
  for (int k = 0; k < NumMshrs; k++) begin
    if (m_valid[k] && m_phase[k] == PhasePark && !hpark_candidate(k) && !hpark_inflight(k)) begin
      m_phase[k] = PhaseDrain;
    end
  end
endtask

task automatic issue_hold(int idx, hold_kind_e kind, int slot);
  hold = '0;
  hold.kind = kind;
  hold.idx = mshr_idx_t'(idx);
  hold.line = m_line[idx];
  hold.way = m_way[idx];
  hold.slot = TargetIdxW'(slot);
  hold.error = m_err[idx];
  if (kind == HOLD_TARGET) hold.target = m_tgt[idx][slot];
  hold_valid = 1;
  hold_shown = now;
  h_mshr = idx;
  h_kind = kind;
  h_slot = slot;
  m_passes[idx]++;
endtask

// A hold that ran out of passes lets the line go and tries again later
task automatic end_hold(int idx);
  if (all_served(idx)) begin
    mshr_retire(idx);
  end else begin
    m_phase[idx] = PhaseWait;
    m_passes[idx] = 0;
    m_retry_at[idx] = now + 40;
  end
endtask

function automatic bit hpark_candidate(int idx);
  if (replay_block) return 0;
  for (int i = 0; i < ParkEntries; i++) begin
    if (pk_valid[i] && !pk_inflight[i] && addr_line(
            pk_fe[i].req.addr
        ) == m_line[idx] && m_hpark[idx] < HoldParkedMax)
      return 1;
  end
  return 0;
endfunction

function automatic bit hpark_inflight(int idx);
  for (int i = 0; i < ParkEntries; i++) begin
    if (pk_valid[i] && pk_inflight[i] && addr_line(pk_fe[i].req.addr) == m_line[idx]) return 1;
  end
  return 0;
endfunction

task automatic gen_push(fe_req_t fe);
  int id;
  id = -1;
  for (int i = 0; i < 256 && id < 0; i++) begin
    int c;
    c = (i + int'(issued) * 7) % 256;
    if (!id_used[c] && !pend.exists(c)) id = c;
  end
  fe.req.id   = xbar_id_t'(id);
  id_used[id] = 1;
  gen_q.push_back(fe);
endtask

// Pick the replay: the oldest parked request of a line whose wait is over
task automatic pick_replay();
  int best;
  bit best_hold;
  best = -1;
  best_hold = 0;
  for (int i = 0; i < ParkEntries; i++) begin
    line_t line;
    int m;
    bit oldest;
    bit wake;
    bit in_hold;
    if (!pk_valid[i] || pk_inflight[i]) continue;
    line = addr_line(pk_fe[i].req.addr);
    m = mshr_find(line);
    in_hold = (m >= 0) && (m_phase[m] == PhasePark) && (m_hpark[m] < HoldParkedMax);
    if (replay_block) continue;
    oldest = 1;
    for (int j = 0; j < ParkEntries; j++) begin
      if (pk_valid[j] && addr_line(
              pk_fe[j].req.addr
          ) == line && (pk_inflight[j] || pk_age[j] < pk_age[i]))
        oldest = 0;
    end
    // A hold round goes on behind older requests of the round still in flight
    if (hold_round && in_hold) begin
      oldest = 1;
      for (int j = 0; j < ParkEntries; j++) begin
        if (pk_valid[j] && addr_line(
                pk_fe[j].req.addr
            ) == line && pk_age[j] < pk_age[i] && !pk_inflight[j])
          oldest = 0;
      end
    end
    if (!oldest) continue;
    case (pk_cause[i])
      PARK_ON_MSHR: wake = in_hold || !m_valid[pk_mshr[i]] || m_line[pk_mshr[i]] != line;
      PARK_ANY_MSHR:
      wake = in_hold || (m < 0 && m_count < mshr_limit) ||
                              (m >= 0 && m_phase[m] == PhaseWait && now - pk_since[i] > 200);
      default: wake = in_hold || (now - pk_since[i] > 16);
    endcase
    if (wake && (best < 0 || pk_age[i] < pk_age[best])) begin
      best = i;
      best_hold = in_hold;
    end
  end
  if (best >= 0) begin
    preplay_valid = 1;
    // A round replay is committed when picked and offered after a delay, as one waiting for its
    // turn at the pipeline would be
    if (hold_round && best_hold) begin
      pk_inflight[best] = 1;
      pk_issue_cause[best] = pk_cause[best];
      if (round_gap > 0) begin
        preplay_valid = 0;
        replay_staged = 1;
        replay_offer_at = now + round_gap;
      end
    end
    preplay = pk_fe[best];
    preplay_slot = ParkIdxW'(best);
    preplay_hold = best_hold;
    preplay_cause = pk_cause[best];
    if (best_hold) m_hpark[mshr_find(addr_line(pk_fe[best].req.addr))]++;
  end
endtask

// Lookup results and the first target for P2
task automatic drive_lookups();
  int idx;
  lk2_valid = lk1_valid;
  lk2_line = lk1_line;
  lk2_set = lk1_set;
  lk1_valid = s.mlkp_valid;
  lk1_line = s.mlkp_line;
  lk1_set = s.mlkp_set;
  wl2_line = wl1_line;
  wl1_line = s.wlkp_line;
  pl2_line = pl1_line;
  pl1_line = s.plkp_line;
  pk2_line = pk1_line;
  pk1_line = s.pklkp_line;
  pk2_replay = pk1_replay;
  pk2_slot = pk1_slot;
  pk1_replay = n_preplay_hs;
  pk1_slot = int'(preplay_slot);

  idx = mshr_find(lk2_line);
  mlkp_view = '0;
  if (idx >= 0) begin
    mlkp_view.hit = 1'b1;
    mlkp_view.idx = mshr_idx_t'(idx);
    mlkp_view.need = m_need[idx];
    mlkp_view.targets_full = (m_tgt[idx].size() >= TargetsPerMshr);
    mlkp_view.in_hold = (m_phase[idx] != PhaseWait);
    mlkp_view.way = m_way[idx];
    mlkp_view.error = m_err[idx];
  end
  mlkp_busy_ways = '0;
  for (int i = 0; i < NumMshrs; i++) begin
    if (m_valid[i] && m_set[i] == lk2_set) mlkp_busy_ways[m_way[i]] = 1'b1;
  end
  mfree_avail = (m_count < mshr_limit);
  mfree_idx   = '0;
  for (int i = NumMshrs - 1; i >= 0; i--) if (!m_valid[i]) mfree_idx = mshr_idx_t'(i);

  // No offer of a target that the pass ahead answered and reports in the next cycle
  first_taken = first_offered && s.prsp_valid && (s.prsp.id == mlkp_first.id);
  idx = mshr_find(lk2_line);
  mlkp_first_valid = lk2_valid && (idx >= 0) && (m_tgt[idx].size() > 0) && !m_served[idx][0] &&
                     !(first_taken && first_offered_idx == idx);
  mlkp_first = (idx >= 0 && m_tgt[idx].size() > 0) ? m_tgt[idx][0] : '0;
  first_offered = mlkp_first_valid;
  first_offered_idx = idx;

  idx = wcb_find(wl2_line);
  wlkp_hit = (idx >= 0);
  wlkp_idx = (idx >= 0) ? wcb_idx_t'(idx) : '0;
  wlkp_mask = (idx >= 0) ? w_mask[idx] : '0;
  wlkp_ack_full = (idx >= 0) && (w_acks[idx].size() >= AckMax);
  wlkp_free = 0;
  wlkp_free_idx = '0;
  for (int i = WcbEntries - 1; i >= 0; i--) begin
    if (!w_valid[i]) begin
      wlkp_free = 1;
      wlkp_free_idx = wcb_idx_t'(i);
    end
  end

  plkp_hit = pers_on && (lines[pers_lno] == pl2_line);
  plkp_winner = slice_id_t'(5);
  pklkp_hit = (pk_find_line(pk2_line) >= 0);
  if (pk2_replay) begin
    pklkp_hit = 0;
    for (int j = 0; j < ParkEntries; j++) begin
      if (pk_valid[j] && j != pk2_slot && pk_age[j] < pk_age[pk2_slot] &&
          addr_line(pk_fe[j].req.addr) == pk2_line)
        pklkp_hit = 1;
    end
  end
endtask

// Drive the sources for the coming cycle; a valid stays up until taken
task automatic drive_sources();
  if (n_xreq_hs) xreq_valid = 0;
  if (!xreq_valid && gen_q.size() > 0 && !xreq_block && pk_count <= ParkEntries - 7) begin
    xreq_valid = 1;
    xreq = gen_q[0];
  end
  if (n_rsp_hs) rsp_valid = 0;
  if (!rsp_valid && rq.size() > 0 && rq_at[0] <= now) begin
    rsp_valid = 1;
    rsp = rq[0];
  end
  if (n_hold_hs) hold_valid = 0;
  if (n_preplay_hs) preplay_valid = 0;
  if (replay_staged) begin
    if (now >= replay_offer_at) begin
      preplay_valid = 1;
      replay_staged = 0;
    end
  end else if (!preplay_valid) begin
    pick_replay();
  end
  if (n_pfwd_hs) pfwd_valid = 0;
  if (!pfwd_valid && fq.size() > 0) begin
    pfwd_valid = 1;
    pfwd = fq[0];
  end
  if (n_snp_hs) snp_valid = 0;
  if (!snp_valid && sq.size() > 0) begin
    snp_valid = 1;
    snp = sq[0];
    snp_shown = now;
  end
  if (n_drain_hs) drain_valid = 0;
  if (!drain_valid) begin
    for (int i = 0; i < WcbEntries && !drain_valid; i++) begin
      if (w_valid[i] && now >= w_wait_until[i] && now >= w_cool[i]) begin
        drain_valid = 1;
        drain_idx   = wcb_idx_t'(i);
        drain_line  = w_line[i];
      end
    end
  end
  rslot_avail = (rs_reserved + rs_queued < resp_slots) && !rslot_block;
  crsv_ready = chance(crsv_rate) && (crsv_held < 4);
  evq_rsv_ready = chance(evq_rate) && (evq_held < 4);
endtask

always @(posedge clk) begin
  #1;
  if (rst_n) begin
    now++;
    trace();
    handle_outputs();
    run_events();
    drive_lookups();
    drive_sources();
    foreach (pend[id]) begin
      if (now - pend[id].born > MaxAge) begin
        fail($sformatf(
             "request id %0d op %0d line %0d not answered in %0d cycles",
             id,
             pend[id].fe.req.op,
             pend[id].lno,
             MaxAge
             ));
        pend.delete(id);
      end
    end
  end
end

// ---------------------------------------------------------------------------------------------
// Test control

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

task automatic wait_idle(int limit, string what);
  int waited;
  waited = 0;
  while ((pend.size() != 0 || gen_q.size() != 0 || rq.size() != 0 || m_count != 0 ||
            pk_count != 0 || deliver_at.size() != 0 || hold_valid || h_inflight) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(10);
  if (waited >= limit) begin
    fail($sformatf(
         "%s: not idle after %0d cycles (pending %0d, MSHRs %0d, parked %0d)",
         what,
         limit,
         pend.size(),
         m_count,
         pk_count
         ));
  end
endtask

task automatic wait_buffer_empty(int limit);
  int waited;
  waited = 0;
  while (waited < limit) begin
    bit any;
    any = 0;
    for (int i = 0; i < WcbEntries; i++) any |= w_valid[i];
    if (!any && m_count == 0) break;
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) fail("write-combining buffer never drained");
endtask

task automatic send_req(fe_req_t fe);
  gen_push(fe);
  num_reqs++;
endtask

task automatic wait_answered(int limit);
  int waited;
  waited = 0;
  while ((pend.size() != 0 || gen_q.size() != 0) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) fail("request not answered in time");
endtask

// Tokens held by the slice by the duplicate tags against the outside world's count
task automatic check_tags();
  for (int lno = 0; lno < NumLines; lno++) begin
    int   held;
    set_t set;
    held = 0;
    set  = set_index(lines[lno]);
    for (int w = 0; w < Ways; w++) begin
      if (shadow[set][w].partial_tag == dup_partial(line_tag(lines[lno])))
        held += int'(shadow[set][w].tokens);
    end
    if (held != Tokens - out_tok[lno] - in_flight_tok[lno]) begin
      fail($sformatf(
           "line %0d: tags hold %0d tokens, outside world expects %0d",
           lno,
           held,
           Tokens - out_tok[lno] - in_flight_tok[lno]
           ));
    end
  end
endtask

// Take every token back with GETX and compare memory's view with the chiplet's
task automatic flush_and_check();
  snoop_rate = 0;
  stray_rate = 0;
  pers_rate  = 0;
  crsv_rate  = 100;
  wait_cycles(400);
  for (int round = 0; round < 8; round++) begin
    for (int lno = 0; lno < NumLines; lno++) begin
      if (out_tok[lno] + in_flight_tok[lno] < Tokens) begin
        ring_req_msg_t msg;
        msg = '0;
        msg.kind = REQ_GETX;
        msg.line = lines[lno];
        msg.requester = slice_id_t'(0);
        sq.push_back(msg);
      end
    end
    wait_cycles(60);
  end
  for (int lno = 0; lno < NumLines; lno++) begin
    if (out_tok[lno] != Tokens || !out_own[lno]) begin
      fail($sformatf("line %0d: %0d tokens came back, owner %0d", lno, out_tok[lno], out_own[lno]));
    end
    if (glob[lno] !== chiplet_val[lno]) fail($sformatf("line %0d: data written back differs", lno));
  end
endtask

initial begin
  int found;
  line_t cand;
  set_t sets[2];

  if (!$value$plusargs("test=%s", test_name)) test_name = "random";
  if (!$value$plusargs("reqs=%d", num_reqs)) num_reqs = 400;
  if (!$value$plusargs("mshrs=%d", mshr_limit)) mshr_limit = 6;
  if (!$value$plusargs("req_rate=%d", req_rate)) req_rate = 60;
  if (!$value$plusargs("snoop_rate=%d", snoop_rate)) snoop_rate = 4;
  if (!$value$plusargs("stray_rate=%d", stray_rate)) stray_rate = 2;
  if (!$value$plusargs("pers_rate=%d", pers_rate)) pers_rate = 0;
  if (!$value$plusargs("deliver_min=%d", deliver_min)) deliver_min = 8;
  if (!$value$plusargs("deliver_max=%d", deliver_max)) deliver_max = 60;
  if (!$value$plusargs("xbar_ready=%d", xbar_ready_rate)) xbar_ready_rate = 70;
  if (!$value$plusargs("crsv_rate=%d", crsv_rate)) crsv_rate = 80;
  if (!$value$plusargs("evq_rate=%d", evq_rate)) evq_rate = 80;
  if (!$value$plusargs("stores=%d", store_share)) store_share = 35;
  if (!$value$plusargs("atomics=%d", atomic_share)) atomic_share = 10;
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
  if (!$value$plusargs("hold_gap=%d", hold_gap)) hold_gap = 0;
  verbose = $test$plusargs("verbose");
  if (!$value$plusargs("drain_delay=%d", drain_delay)) drain_delay = 0;
  if (!$value$plusargs("resp_slots=%d", resp_slots)) resp_slots = RespSlots;
  $display("pipeline test %s: %0d requests, %0d MSHRs", test_name, num_reqs, mshr_limit);

  // Six lines in each of two sets, more than the set has ways
  sets[0] = set_t'(5);
  sets[1] = set_t'(77 % Sets);
  found   = 0;
  for (int n = 1; found < NumLines && n < 1000000; n++) begin
    cand = line_t'(n * 3 + 1024);
    if (set_index(cand) == sets[found%2] && line_no(cand) < 0) begin
      lines[found] = cand;
      found++;
    end
  end
  for (int lno = 0; lno < NumLines; lno++) begin
    for (int w = 0; w < LineBits / 32; w++) glob[lno][w*32+:32] = $urandom();
    chiplet_val[lno] = glob[lno];
    out_tok[lno] = Tokens;
    out_own[lno] = 1;
    in_flight_tok[lno] = 0;
  end

  cfg = '0;
  cfg.atomics_en = 1'b1;
  cfg.timeout = TimeoutW'(DefaultTimeout);
  rsp_valid = 0;
  hold_valid = 0;
  preplay_valid = 0;
  pfwd_valid = 0;
  snp_valid = 0;
  drain_valid = 0;
  xreq_valid = 0;
  rsp = '0;
  hold = '0;
  preplay = '0;
  preplay_slot = '0;
  preplay_hold = 0;
  preplay_cause = PARK_ON_MSHR;
  pfwd = '0;
  snp = '0;
  drain_idx = '0;
  drain_line = '0;
  xreq = '0;
  rslot_avail = 0;
  crsv_ready = 0;
  evq_rsv_ready = 0;
  mlkp_view = '0;
  mlkp_busy_ways = '0;
  mlkp_first_valid = 0;
  mlkp_first = '0;
  mfree_avail = 0;
  mfree_idx = '0;
  plkp_hit = 0;
  plkp_winner = '0;
  pt_entries = '0;
  wlkp_hit = 0;
  wlkp_idx = '0;
  wlkp_mask = '0;
  wlkp_ack_full = 0;
  wlkp_free = 0;
  wlkp_free_idx = '0;
  wrd_data = '0;
  pklkp_hit = 0;
  now = 0;

  rst_n = 0;
  wait_cycles(5);
  rst_n = 1;
  wait_cycles(2);

  case (test_name)
    "dr1": test_dr1();
    "dr2": test_dr2();
    "dr5": test_dr5();
    "dr7": test_dr7();
    "hits": test_hits();
    "err": test_err();
    "pers": test_pers();
    "replay_cause": test_replay_cause();
    "order_hold": test_order_hold();
    "err_parked": test_err_parked();
    default: test_random();
  endcase

  $display(
      "requests %0d answered %0d merged stores %0d store_done %0d bypasses %0d escalations %0d hold drains %0d unserved hold passes %0d",
      issued, answered, merged_stores, store_dones, bypasses, escalations, hold_drains,
      hold_unserved);
  $display(
      "home-bound token messages %0d (write-backs %0d), snoop replies %0d, persistent forwards %0d",
      n_evict, n_writeback, n_snoop_reply, n_pfwd_reply);
  $display("clean misses %0d", clean_misses);
  if (store_dones != merged_stores) fail("store_done count differs from merged stores");
  $display("loads accepted %0d, counted as hit, miss or join %0d", loads_accepted, loads_counted);
  if (loads_counted != loads_accepted) fail("accepted loads not each counted once");
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", errors);
  $finish;
end

// Cycle watchdog
initial begin
  #1;
  wait (max_cycles > 0);
  while (now < longint'(max_cycles)) @(posedge clk);
  $display("TEST FAILED: watchdog at %0d cycles", max_cycles);
  $fatal(1, "watchdog");
end

// Random traffic, then drain and compare
task automatic test_random();
  traffic_on = 1;
  while (issued < num_reqs) begin
    wait_cycles(100);
    $display("cycle %0d: %0d issued, %0d answered, %0d pending, %0d MSHRs, %0d parked", now,
             issued, answered, pend.size(), m_count, pk_count);
  end
  snoop_rate = 0;
  stray_rate = 0;
  pers_rate  = 0;
  wait_idle(40000, "traffic");
  wait_buffer_empty(40000);
  wait_idle(4000, "drain");
  check_tags();
  flush_and_check();
endtask

function automatic int last_id();
  return int'(gen_q[gen_q.size()-1].req.id);
endfunction

function automatic bit was_bypassed(int id);
  foreach (bypass_ids[i]) if (bypass_ids[i] == id) return 1;
  return 0;
endfunction

task automatic quiet();
  traffic_on = 1;
  num_reqs   = 0;
  snoop_rate = 0;
  stray_rate = 0;
  pers_rate  = 0;
endtask

task automatic finish_directed();
  wait_idle(20000, test_name);
  drain_delay = 0;
  for (int i = 0; i < WcbEntries; i++) w_cool[i] = now;
  wait_buffer_empty(20000);
  wait_idle(4000, "drain");
  check_tags();
  flush_and_check();
endtask

// The fill bypass is taken only when no buffered store could be missed
task automatic test_dr1();
  int id_with_store;
  int id_clean;
  quiet();
  drain_delay = 5000;
  deliver_min = 20;
  deliver_max = 30;
  send_req(make_req(0, OP_STORE, SCOPE_CHIPLET, 1'b0));
  wait_answered(2000);
  if (wcb_find(lines[0]) < 0) fail("store is not in the write-combining buffer");
  send_req(make_req(0, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  id_with_store = last_id();
  wait_answered(2000);
  // The bypass reports a cycle after its answer
  wait_cycles(2);
  if (was_bypassed(id_with_store)) fail("fill bypass taken over a buffered store");
  send_req(make_req(1, OP_LOAD, SCOPE_CHIPLET, 1'b1));
  id_clean = last_id();
  wait_answered(2000);
  wait_cycles(2);
  if (!was_bypassed(id_clean)) fail("fill bypass not taken for a line with no buffered store");
  $display("DR-1: load over buffered store answered through the hold, clean fill bypassed");
  finish_directed();
endtask

// A parked atomic is reissued, and escalates, after its read MSHR retires
task automatic test_dr2();
  int idx;
  int waited;
  quiet();
  deliver_min = 30;
  deliver_max = 30;
  force_partial = 1;
  hold_gap = 20;
  send_req(make_req(2, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  send_req(make_req(2, OP_LOAD, SCOPE_CHIPLET, 1'b1));
  wait_cycles(4);
  xreq_block = 1;
  send_req(make_req(2, OP_ATOMIC, SCOPE_DEVICE, 1'b0));
  waited = 0;
  do begin
    @(posedge clk);
    idx = mshr_find(lines[2]);
    waited++;
  end while ((idx < 0 || m_phase[idx] == PhaseWait) && waited < 2000);
  xreq_block = 0;
  wait_cycles(20);
  force_partial = 0;
  hold_gap = 0;
  wait_answered(6000);
  if (escalations == 0) fail("reissued atomic did not escalate its new MSHR");
  $display("DR-2: parked atomic reissued after its MSHR retired, %0d escalations", escalations);
  finish_directed();
endtask

// A store parked behind a read miss raises the MSHR's need and drains in the hold
task automatic test_dr5();
  int idx;
  quiet();
  deliver_min = 80;
  deliver_max = 80;
  drain_delay = 5000;
  send_req(make_req(3, OP_LOAD, SCOPE_CHIPLET, 1'b1));
  wait_cycles(15);
  idx = mshr_find(lines[3]);
  if (idx < 0) fail("load miss allocated no MSHR");
  send_req(make_req(3, OP_STORE, SCOPE_CHIPLET, 1'b1));
  wait_cycles(15);
  if (need_raises.size() == 0 || need_raises[0] != idx) fail("parked store did not raise the need");
  wait_answered(4000);
  wait_cycles(50);
  if (hold_merges == 0) fail("parked store was not merged inside the hold");
  if (hold_drains == 0) fail("the hold did not drain the line's entry");
  if (wcb_find(lines[3]) >= 0) fail("entry still buffered after the hold");
  $display("DR-5: need raised, store merged and drained in the hold");
  finish_directed();
endtask

// Hold passes never wait for a response slot
task automatic test_dr7();
  int idx;
  int waited;
  quiet();
  deliver_min = 20;
  deliver_max = 20;
  force_all = 1;
  hold_rslot_block = 1;
  send_req(make_req(4, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  send_req(make_req(4, OP_LOAD, SCOPE_CHIPLET, 1'b1));
  waited = 0;
  while (!rslot_block && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  hold_rslot_block = 0;
  snoop_rate = 25;
  wait_cycles(300);
  snoop_rate = 0;
  if (hold_unserved == 0) fail("no hold pass reported a missing slot");
  if (max_hold_wait > 8) fail($sformatf("a hold replay waited %0d cycles", max_hold_wait));
  if (max_snp_wait > 40) fail($sformatf("a snoop waited %0d cycles", max_snp_wait));
  idx = mshr_find(lines[4]);
  if (idx < 0) fail("MSHR retired without serving its target");
  rslot_block = 0;
  wait_answered(4000);
  $display("DR-7: %0d hold passes without a slot, longest hold wait %0d, longest snoop wait %0d",
           hold_unserved, max_hold_wait, max_snp_wait);
  force_all = 0;
  finish_directed();
endtask

// Back-to-back read hits on one set, both sectors, measured from handshake to response
task automatic test_hits();
  int ids[$];
  longint first_at;
  quiet();
  force_all = 1;
  deliver_min = 10;
  deliver_max = 10;
  xbar_ready_rate = 100;
  evq_rate = 100;
  resp_slots = 16;
  send_req(make_req(0, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  send_req(make_req(2, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  wait_answered(2000);
  wait_cycles(20);
  for (int i = 0; i < 16; i++) begin
    send_req(make_req((i % 2) * 2, OP_LOAD, SCOPE_CHIPLET, (i / 2) % 2));
    ids.push_back(last_id());
  end
  first_at = now;
  wait_answered(2000);
  foreach (ids[i]) begin
    $display("hit %0d id %0d accepted at cycle %0d", i, ids[i], born_at[ids[i]]);
    if (lat[ids[i]] != 4) fail($sformatf("read hit %0d took %0d cycles", i, lat[ids[i]]));
  end
  if (born_at[ids[15]] - born_at[ids[0]] != 15)
    fail("back-to-back hits did not sustain one a cycle");
  $display("read hits: latency %0d cycles from handshake to response, 16 hits in %0d cycles",
           lat[ids[0]], now - first_at);
  force_all = 0;
  finish_directed();
endtask

// A memory read error ends the wait with error responses and discards buffered stores
task automatic test_err();
  int id_store;
  int id_load;
  line_data_t kept_value;
  quiet();
  drain_delay = 5000;
  deliver_min = 20;
  deliver_max = 20;
  force_error = 1;
  kept_value  = chiplet_val[5];
  send_req(make_req(5, OP_STORE, SCOPE_DEVICE, 1'b0));
  id_store = last_id();
  wait_cycles(20);
  send_req(make_req(5, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  id_load = last_id();
  error_ok[id_store] = 1;
  error_ok[id_load] = 1;
  wait_answered(3000);
  if (memerrs != 1) fail("memory error not reported to the MSHR");
  if (discards != 1) fail("buffered stores of the failed line not discarded");
  force_error = 0;
  error_ok.delete();
  // The discarded store never took effect
  chiplet_val[5] = kept_value;
  // The line works again afterwards
  send_req(make_req(5, OP_LOAD, SCOPE_CHIPLET, 1'b1));
  wait_answered(3000);
  $display("read error: %0d MSHR error, %0d buffer discard, error responses seen", memerrs,
           discards);
  finish_directed();
endtask

task automatic start_persistent(int lno);
  pers_on = 1;
  pers_lno = lno;
  pers_end = now + 100000;
  pt_entries[5] = '{valid: 1'b1, line: lines[lno], marked: 1'b0};
  fq.push_back('{line: lines[lno], winner: slice_id_t'(5)});
endtask

task automatic stop_persistent();
  pers_on = 0;
  pt_entries[5] = '0;
endtask

// Persistent forwards send every token to the winner, except during the slice's own hold
task automatic test_pers();
  int idx;
  int waited;
  int replies;
  quiet();
  force_all   = 1;
  deliver_min = 10;
  deliver_max = 10;
  send_req(make_req(6, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  wait_answered(2000);
  wait_cycles(10);
  if (out_tok[6] != 0) fail("line not held with every token");
  start_persistent(6);
  wait_cycles(40);
  if (out_tok[6] != Tokens || !out_own[6]) fail("forward did not send every token to the winner");
  if (n_pfwd_reply == 0) fail("no persistent forward seen");
  stop_persistent();

  // Forward during the hold is put off with a kick
  hold_gap = 40;
  send_req(make_req(6, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  send_req(make_req(6, OP_LOAD, SCOPE_CHIPLET, 1'b1));
  waited = 0;
  do begin
    @(posedge clk);
    idx = mshr_find(lines[6]);
    waited++;
  end while ((idx < 0 || m_phase[idx] == PhaseWait) && waited < 2000);
  replies = n_pfwd_reply;
  start_persistent(6);
  wait_cycles(20);
  if (n_pfwd_reply != replies) fail("tokens forwarded during the slice's own hold");
  if (n_pkick == 0) fail("forward during the hold did not kick the table");
  hold_gap = 0;
  wait_answered(2000);
  wait_cycles(60);
  if (out_tok[6] != Tokens) fail("tokens not forwarded after the hold");
  stop_persistent();
  $display("persistent: %0d forwards, %0d kicks", n_pfwd_reply, n_pkick);
  force_all = 0;
  finish_directed();
endtask

// A replayed request escalates its new MSHR when it had parked on an MSHR that retired, and not
// when it parked for want of a free MSHR, whatever tokens of the line the slice still holds
task automatic test_replay_cause();
  int idx;
  int waited;
  int count_before;
  quiet();

  // Leave one token and the data of line 7 in the slice
  force_partial = 1;
  deliver_min   = 10;
  deliver_max   = 10;
  send_req(make_req(7, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  wait_answered(2000);
  wait_idle(2000, "partial fill");
  force_partial = 0;
  if (out_tok[7] != Tokens - 1) fail("line 7 does not hold exactly one token");

  // Park an atomic on line 7 while the only MSHR waits on line 8
  mshr_limit  = 1;
  deliver_min = 200;
  deliver_max = 200;
  send_req(make_req(8, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  wait_cycles(20);
  count_before = escalations;
  send_req(make_req(7, OP_ATOMIC, SCOPE_DEVICE, 1'b0));
  wait_cycles(20);
  if (pk_count != 1 || pk_cause[pk_find_line(lines[7])] != PARK_ANY_MSHR) begin
    fail("atomic did not park for want of an MSHR");
  end
  deliver_min = 10;
  deliver_max = 10;
  wait_answered(4000);
  wait_idle(4000, "any-MSHR replay");
  if (escalations != count_before) fail("replay that waited for a free MSHR escalated");
  mshr_limit = 6;

  // Park an atomic on a read MSHR of line 9, as in the DR-2 case
  deliver_min = 30;
  deliver_max = 30;
  force_partial = 1;
  hold_gap = 20;
  send_req(make_req(9, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  send_req(make_req(9, OP_LOAD, SCOPE_CHIPLET, 1'b1));
  wait_cycles(4);
  xreq_block = 1;
  send_req(make_req(9, OP_ATOMIC, SCOPE_DEVICE, 1'b0));
  waited = 0;
  do begin
    @(posedge clk);
    idx = mshr_find(lines[9]);
    waited++;
  end while ((idx < 0 || m_phase[idx] == PhaseWait) && waited < 2000);
  block_after_stay = 1;
  xreq_block = 0;

  // Hold the replay back once it has stayed in the hold, until the MSHR has retired and a GETX
  // has taken every token
  waited = 0;
  while ((mshr_find(
      lines[9]
  ) >= 0 || pk_count == 0) && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  if (pk_count != 1 || pk_cause[pk_find_line(lines[9])] != PARK_ON_MSHR) begin
    fail("atomic is not parked on the retired MSHR");
  end
  force_partial = 0;
  hold_gap = 0;
  crsv_rate = 100;
  begin
    ring_req_msg_t msg;
    msg = '0;
    msg.kind = REQ_GETX;
    msg.line = lines[9];
    msg.requester = slice_id_t'(0);
    sq.push_back(msg);
  end
  waited = 0;
  while (out_tok[9] != Tokens && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (out_tok[9] != Tokens) fail("GETX did not take the tokens of line 9");
  count_before = escalations;
  block_after_stay = 0;
  replay_block = 0;
  wait_answered(4000);
  if (escalations != count_before + 1 || escalated_lines[escalated_lines.size()-1] != lines[9]) begin
    fail("replay whose MSHR retired did not escalate");
  end
  $display("replay cause: any-MSHR replay kept transient, retired-MSHR replay escalated");
  finish_directed();
endtask

// A store parked behind an atomic stays parked while the atomic stays in the hold, even when it
// reaches P2 long after the atomic
task automatic test_order_hold();
  fe_req_t atomic;
  fe_req_t store;
  int idx;
  int waited;
  quiet();
  deliver_min = 30;
  deliver_max = 30;
  force_all = 1;
  hold_round = 1;
  round_gap = 6;
  park_rslot_block = 1;
  send_req(make_req(10, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  wait_cycles(4);
  atomic = make_req(10, OP_ATOMIC, SCOPE_DEVICE, 1'b0);
  atomic.req.amo_op = AMO_ADD;
  atomic.req.amo_size = AMO_SIZE_64;
  atomic.req.addr[SectorOffsetW-1:0] = SectorOffsetW'(16);
  send_req(atomic);
  store = make_req(10, OP_STORE, SCOPE_DEVICE, 1'b0);
  store.req.mask = '1;
  send_req(store);
  wait_cycles(20);
  if (pk_count != 2) fail($sformatf("%0d requests parked behind the load, expected 2", pk_count));

  // The hold answers the load, then no response slot is left for the atomic
  waited = 0;
  while (!rslot_block && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (!rslot_block) fail("hold never reached its parked requests");
  $display("cycle %0d: parked round of the hold started without response slots", now);
  waited = 0;
  do begin
    @(posedge clk);
    idx = mshr_find(lines[10]);
    waited++;
  end while (idx >= 0 && waited < 2000);
  if (idx >= 0) fail("MSHR did not retire after its hold");
  $display("cycle %0d: MSHR retired with %0d requests parked", now, pk_count);
  if (wcb_find(lines[10]) >= 0) fail("store merged while the older atomic stayed parked");
  park_rslot_block = 0;
  rslot_block = 0;
  hold_round = 0;
  wait_answered(4000);
  $display("ordered hold round: atomic and store answered in acceptance order");
  force_all = 0;
  finish_directed();
endtask

// Parked loads answered with a read error are counted, as misses
task automatic test_err_parked();
  fe_req_t atomic;
  int first_id;
  line_data_t kept_value;
  quiet();
  deliver_min = 30;
  deliver_max = 30;
  force_error = 1;
  send_req(make_req(11, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  first_id = last_id();
  error_ok[first_id] = 1;
  wait_cycles(4);
  kept_value = chiplet_val[11];
  atomic = make_req(11, OP_ATOMIC, SCOPE_DEVICE, 1'b0);
  send_req(atomic);
  error_ok[last_id()] = 1;
  send_req(make_req(11, OP_LOAD, SCOPE_CHIPLET, 1'b1));
  error_ok[last_id()] = 1;
  send_req(make_req(11, OP_LOAD, SCOPE_CHIPLET, 1'b0));
  error_ok[last_id()] = 1;
  wait_cycles(20);
  if (pk_count != 3) fail($sformatf("%0d requests parked behind the load, expected 3", pk_count));
  wait_answered(3000);
  if (memerrs == 0) fail("memory error not reported to the MSHR");
  force_error = 0;
  error_ok.delete();
  // The atomic answered with the error never took effect
  chiplet_val[11] = kept_value;
  wait_idle(2000, "error");
  $display("parked loads after a read error: %0d loads accepted, %0d counted", loads_accepted,
           loads_counted);
  if (loads_counted != loads_accepted) fail("a load answered with the error was not counted");
  send_req(make_req(11, OP_LOAD, SCOPE_CHIPLET, 1'b1));
  wait_answered(3000);
  finish_directed();
endtask
