"""Store queue and CSB reference model"""

ROB_MASK = 0xFF
CSB_ENTRIES = 6
CMT_MAX = 8

OP_STORE, OP_AMO, OP_LR, OP_SC, OP_FENCE = 0, 1, 2, 3, 4
FAULT_NONE, FAULT_PAGE, FAULT_ACCESS, FAULT_MISALIGN = 0, 1, 2, 3

COMPLETE_LIMIT = 64
OFFER_LIMIT = 0
REPLAY_DELAY = 1
COPY_STRIKES = 3


def older(a, b):
    return a != b and ((a - b) & ROB_MASK) >= 0x80


def at_or_younger(rob, flush_rob):
    return ((rob - flush_rob) & ROB_MASK) < 0x80


def store_bytes(va, size, data):
    """Map window position (0..15 from the store's word) to byte value."""
    offset = va & 7
    count = 1 << size
    return {offset + n: (data >> (8 * n)) & 0xFF for n in range(count)}


def store_masks(va, size):
    offset = va & 7
    bits = ((1 << (1 << size)) - 1) << offset
    return bits & 0xFF, (bits >> 8) & 0xFF, bits > 0xFF


class ModelError(AssertionError):
    pass


class Store:
    def __init__(self, idx, tid, rob, op, size, seq, cycle):
        self.idx = idx
        self.tid = tid
        self.rob = rob
        self.op = op
        self.size = size
        self.seq = seq
        self.born = cycle
        self.addr = "none"
        self.addr_cycle = None
        self.va = 0
        self.words = []
        self.fault = FAULT_NONE
        self.miss_high = 0
        self.data = None
        self.data_cycle = None
        self.cmt_cycle = None
        self.completed = False
        self.copied = 0
        self.ready_since = None
        self.wake = None
        self.wake_cycle = None
        self.prefault = FAULT_NONE
        self.walk_id = None

    def byte(self, word, pos):
        return store_bytes(self.va, self.size, self.data)[pos + 8 * word]

    def lines(self):
        """Line addresses of the store's words, in order, with their word list."""
        out = []
        for k, (paw, _) in enumerate(self.words):
            line = paw >> 3
            if out and out[-1][0] == line:
                out[-1][1].append(k)
            else:
                out.append((line, [k]))
        return out

    def two_lines(self):
        return len(self.lines()) == 2


class CsbEntry:
    def __init__(self, line, cycle):
        self.line = line
        self.mask = 0
        self.data = [0] * 64
        self.idx = None
        self.state = "idle"
        self.idle_since = cycle + 1
        self.created = cycle
        self.done_cycle = None
        self.wait_mshr = None

    def word_mask(self, word):
        return (self.mask >> (8 * word)) & 0xFF


class Load:
    def __init__(self, pipe, tid, rob, va9, mask, cycle, vpn=0, ppn=0):
        self.pipe = pipe
        self.tid = tid
        self.rob = rob
        self.va9 = va9
        self.mask = mask
        self.vpn = vpn
        self.ppn = ppn
        self.others = []
        self.others_leaving = []
        self.e1 = cycle
        self.pa = None
        self.kill = 0
        self.sq_pick = None
        self.sq_ambiguous = False
        self.csb_pick = None
        self.csb_mask_e1 = 0


class SqCsbModel:
    """Cycle model of both queues, stepped once per observed cycle."""

    def __init__(self, threads, depth, log):
        self.threads = threads
        self.depth = depth
        self.log = log
        self.stats = {}
        self.tracing = False
        self.reset_state()

    def bump(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    def reset_state(self):
        self.sq = {}
        self.csb = [[] for _ in range(2)]
        self.seq = 0
        self.fence_due = {}
        self.csb_free_due = {}
        self.retry_cycle = [-10, -10]
        self.copy_strikes = [0, 0]
        self.last_copy = [-10, -10]
        self.offer_cycle = -10
        self.e1_loads = []
        self.in_reset = True

    def fail(self, cycle, text):
        raise ModelError(f"cycle {cycle}: {text}")

    # Visibility rules
    def committed_before(self, store, cycle):
        return store.cmt_cycle is not None and store.cmt_cycle < cycle

    def sq_pick(self, load, cycle, leaving):
        """Youngest older store of the load's VA[19:12] on its word, and the stores of other pages there.
        A high word in the page's first double word crosses in from the page before and counts as the
        load's page."""
        best = None
        for store in self.sq.values():
            if store.tid != load.tid or store.op != OP_STORE:
                continue
            if store.addr != "known" or store.addr_cycle >= cycle:
                continue
            if store.cmt_cycle is None and not older(store.rob, load.rob):
                continue
            same_page = ((store.va >> 12) & 0xFF) == load.vpn
            for k, (paw, mask) in enumerate(store.words):
                if (paw & 0x1FF) != load.va9 or not mask & load.mask:
                    continue
                if same_page or (k == 1 and load.va9 == 0):
                    if best is None or store.seq > best.seq:
                        best = store
                else:
                    (load.others_leaving if store.idx in leaving else load.others).append((store, paw >> 9))
        return best

    def csb_pick(self, load, cycle):
        best = None
        for entry in self.csb[load.tid]:
            if entry.created >= cycle:
                continue
            if (entry.line & 0x3F) != (load.va9 >> 3):
                continue
            if entry.word_mask(load.va9 & 7) & load.mask:
                best = entry
        return best

    # Per-cycle processing
    def trace(self, cycle, obs):
        parts = []
        for key in ("disp", "aw", "std", "done", "retry", "error", "fill"):
            if obs.get(key) is not None:
                value = obs[key]
                if key == "aw":
                    value = (value["idx"], hex(value["va"]), value["fault"], value["miss"])
                parts.append(f"{key}={value}")
        for key in ("commits", "flush"):
            if obs.get(key):
                parts.append(f"{key}={obs[key]}")
        if obs.get("release_set"):
            parts.append(f"release={sorted(obs['release_set'])}")
        if obs.get("m_stc_valid"):
            parts.append(f"stc={obs['m_stc_sq_idx']}")
        for tid in range(self.threads):
            if obs.get("drain_valid", 0) >> tid & 1:
                parts.append(f"offer{tid}={obs['drain_csb_idx'][tid]}{'*' if obs['drain_take'] >> tid & 1 else ''}"
                             f"[{obs['drain_line'][tid]:#x}/{obs['drain_mask'][tid]:#x}]")
            if obs.get("csb_free_valid", 0) >> tid & 1:
                parts.append(f"free{tid}={obs['csb_free_idx'][tid]}")
        parts.append(f"empty={obs.get('csb_empty')} cnt={obs.get('sq_cmt_count_t0')},{obs.get('sq_cmt_count_t1')}")
        self.log.info(f"trace {cycle}: " + " ".join(parts))

    def process(self, cycle, obs):
        if self.tracing:
            self.trace(cycle, obs)
        if not obs["rst_n"]:
            if obs.get("reset_checked"):
                self.check_reset_outputs(cycle, obs)
            self.reset_state()
            return
        self.in_reset = False
        obs["flush_set"] = set()
        for tid, flush_rob in obs["flush"]:
            obs["flush_set"] |= {s.idx for s in self.sq.values() if s.tid == tid and s.cmt_cycle is None
                                 and at_or_younger(s.rob, flush_rob)}
        self.csb_busy = [bool(entries) for entries in self.csb]
        self.check_flops(cycle, obs)
        self.check_e2(cycle, obs)
        self.take_e1(cycle, obs)
        self.apply(cycle, obs)

    def check_reset_outputs(self, cycle, obs):
        for name in ("m_stc_valid", "rpl_valid", "sq_valid_vec", "drain_valid", "csb_free_valid",
                     "s_std_ready", "sq_cmt_count_t0", "sq_cmt_count_t1"):
            if obs[name]:
                self.fail(cycle, f"{name} = {obs[name]:#x} during reset")

    def check_flops(self, cycle, obs):
        valid = 0
        for store in self.sq.values():
            valid |= 1 << store.idx
        if obs["sq_valid_vec"] != valid:
            self.fail(cycle, f"sq_valid_vec {obs['sq_valid_vec']:#x}, model {valid:#x}")

        for store in self.sq.values():
            bit = 1 << store.idx
            if bool(obs["sq_tid_vec"] & bit) != bool(store.tid):
                self.fail(cycle, f"sq_tid_vec bit {store.idx} wrong")
            if store.addr == "fault":
                continue
            if store.op == OP_STORE:
                blocking = store.addr != "known" or store.addr_cycle >= cycle
            else:
                blocking = not store.completed
            if bool(obs["sq_blocking_vec"] & bit) != blocking:
                self.fail(cycle, f"sq_blocking_vec bit {store.idx} = {int(not blocking)}, "
                          f"model {int(blocking)} (op {store.op} addr {store.addr})")

        # Committed count per thread
        for tid in range(2):
            count = sum(1 for s in self.sq.values() if s.tid == tid and self.committed_before(s, cycle))
            seen = obs[f"sq_cmt_count_t{tid}"]
            if seen != count:
                self.fail(cycle, f"sq_cmt_count_t{tid} {seen}, model {count}")
            if count > CMT_MAX:
                self.fail(cycle, f"thread {tid} holds {count} committed entries")

        # Store-pipe lookup
        store = self.sq.get(obs["look_sq_idx"])
        if store is not None:
            got = (obs["look_tid"], obs["look_rob"], obs["look_size"], obs["look_op"])
            want = (store.tid, store.rob, store.size, store.op)
            if got != want:
                self.fail(cycle, f"lookup of {store.idx} gave {got}, model {want}")

        self.check_completion(cycle, obs)
        self.check_replay_offer(cycle, obs)
        self.check_csb_flops(cycle, obs)

    def check_completion(self, cycle, obs):
        due = self.fence_due.pop(cycle, None)
        if not obs["m_stc_valid"]:
            if due is not None:
                self.fail(cycle, f"fence {due.idx} released but not completed")
            return
        idx = obs["m_stc_sq_idx"]
        if due is not None:
            if due.idx != idx:
                self.fail(cycle, f"completion of {idx} while fence {due.idx} was due")
            store = due
        else:
            store = self.sq.get(idx)
        if store is None:
            self.fail(cycle, f"completion of entry {idx} that is not in the queue")
        if store.completed:
            self.fail(cycle, f"entry {idx} completed twice")
        if (obs["m_stc_tid"], obs["m_stc_rob"]) != (store.tid, store.rob):
            self.fail(cycle, f"completion of {idx} names thread {obs['m_stc_tid']} rob "
                      f"{obs['m_stc_rob']}, model {store.tid} {store.rob}")
        fault, data = obs["m_stc_fault"], obs["m_stc_data"]
        if store.op == OP_FENCE:
            if due is None:
                self.fail(cycle, f"fence {idx} completed without its release")
            want = (FAULT_NONE, 0)
        elif store.addr == "fault":
            if store.addr_cycle > cycle - 2:
                self.fail(cycle, f"faulted store {idx} completed too early")
            want = (store.fault, store.va)
        elif store.op == OP_STORE:
            if store.addr != "known" or store.addr_cycle > cycle - 2:
                self.fail(cycle, f"store {idx} completed before its address")
            if store.data_cycle is None or store.data_cycle > cycle - 1:
                self.fail(cycle, f"store {idx} completed before its data")
            want = (FAULT_NONE, 0)
        else:
            self.fail(cycle, f"atomic {idx} completed without a fault")
        if (fault, data) != want:
            self.fail(cycle, f"completion of {idx}: fault {fault} data {data:#x}, model {want[0]} {want[1]:#x}")
        store.completed = True
        self.bump("complete")

    def check_replay_offer(self, cycle, obs):
        # The offer is registered, so a woken entry shows one cycle later, and a taken offer
        # leaves a gap of one cycle before the next
        woken = [s for s in self.sq.values() if s.wake == "woken" and s.wake_cycle < cycle]
        offered_before = self.offer_cycle == cycle - 1
        if obs["rpl_valid"]:
            self.offer_cycle = cycle
        if not obs["rpl_valid"]:
            late = [s for s in woken if s.wake_cycle < cycle - REPLAY_DELAY]
            if late and not offered_before:
                self.fail(cycle, f"replay of entry {late[0].idx} not offered")
            return
        store = self.sq.get(obs["rpl_sq_idx"])
        if store is None or store.wake != "woken":
            self.fail(cycle, f"replay offer of entry {obs['rpl_sq_idx']} that waits on nothing")
        got = (obs["rpl_tid"], obs["rpl_rob"], obs["rpl_size"], obs["rpl_op"], obs["rpl_va"], obs["rpl_prefault"])
        want = (store.tid, store.rob, store.size, store.op, store.va, store.prefault)
        if got != want:
            self.fail(cycle, f"replay offer of {store.idx}: {got}, model {want}")

    def check_csb_flops(self, cycle, obs):
        for tid in range(self.threads):
            entries = self.csb[tid]
            empty = not entries
            if bool(obs["csb_empty"] >> tid & 1) != empty:
                self.fail(cycle, f"csb_empty[{tid}] {obs['csb_empty'] >> tid & 1}, model {int(empty)}")
            if len(entries) > CSB_ENTRIES:
                self.fail(cycle, f"thread {tid} CSB holds {len(entries)} entries")

            # Free pulses
            due = self.csb_free_due.pop((cycle, tid), None)
            free = obs["csb_free_valid"] >> tid & 1
            if due is not None:
                if not free or obs["csb_free_idx"][tid] != due.idx:
                    self.fail(cycle, f"thread {tid} CSB entry {due.idx} not freed the cycle after its result")
            elif free:
                self.fail(cycle, f"thread {tid} CSB free pulse for entry {obs['csb_free_idx'][tid]} unexpected")

            # Drain offer
            pending = [e for e in entries if e.state not in ("sent", "done")]
            head = pending[0] if pending else None
            offered = obs["drain_valid"] >> tid & 1
            if cycle == self.retry_cycle[tid] + 1:
                continue
            if not offered:
                if head is not None and head.state == "idle" and head.idle_since < cycle - OFFER_LIMIT:
                    self.fail(cycle, f"thread {tid} CSB holds line {head.line:#x} but offers nothing")
                continue
            if head is None or head.state != "idle":
                self.fail(cycle, f"thread {tid} offers a drain with no entry ready "
                          f"({'none' if head is None else head.state})")
            idx = obs["drain_csb_idx"][tid]
            self.bind(cycle, tid, head, idx)
            if obs["drain_line"][tid] != head.line or obs["drain_mask"][tid] != head.mask:
                self.fail(cycle, f"thread {tid} drain of entry {idx}: line {obs['drain_line'][tid]:#x} mask "
                          f"{obs['drain_mask'][tid]:#018x}, model line {head.line:#x} mask {head.mask:#018x}")
            data = obs["drain_data"][tid]
            for pos in range(64):
                if head.mask >> pos & 1 and (data >> (8 * pos)) & 0xFF != head.data[pos]:
                    self.fail(cycle, f"thread {tid} drain of entry {idx}: byte {pos} "
                              f"{(data >> (8 * pos)) & 0xFF:#x}, model {head.data[pos]:#x}")

        if self.threads == 1:
            if obs["drain_valid"] >> 1 or obs["csb_free_valid"] >> 1 or obs["sq_cmt_count_t1"]:
                self.fail(cycle, "thread 1 output active in a one-thread build")

    def bind(self, cycle, tid, entry, idx):
        if entry.idx is None:
            if any(e.idx == idx for e in self.csb[tid] if e is not entry):
                self.fail(cycle, f"thread {tid} CSB index {idx} used by two live entries")
            entry.idx = idx
        elif entry.idx != idx:
            self.fail(cycle, f"thread {tid} CSB entry for line {entry.line:#x} is index {entry.idx}, "
                      f"design names {idx}")

    # Forward results in E2
    def check_e2(self, cycle, obs):
        for load in self.e1_loads:
            pipe = load.pipe
            load.pa = obs["fwd_e2_pa"][pipe]
            load.kill = obs["fwd_e2_kill"] >> pipe & 1
            sq = {k: obs[f"sq_fwd_{k}"][pipe] for k in ("cand", "hit", "wait_data", "partial", "alias", "data", "idx")}
            csb = {k: obs[f"csb_fwd_{k}"][pipe] for k in ("cand", "hit", "partial", "alias", "data", "idx")}
            self.check_sq_result(cycle, load, sq, obs["std"])
            self.check_sq_other(cycle, load, obs["sq_fwd_other"][pipe], obs["sq_fwd_other_idx"][pipe])
            self.check_csb_result(cycle, load, csb)
        self.e1_loads = []

    def check_sq_result(self, cycle, load, sq, std):
        flags = (sq["cand"], sq["hit"], sq["wait_data"], sq["partial"], sq["alias"])
        store = load.sq_pick
        if load.kill or store is None:
            if any(flags):
                self.fail(cycle, f"pipe {load.pipe} load t{load.tid} rob {load.rob} word {load.va9:#x}: "
                          f"SQ flags {flags}, model none (kill {load.kill})")
            return
        if load.sq_ambiguous and not sq["cand"]:
            self.bump("sq_hold_dropped")
            return
        k = next(k for k, (paw, mask) in enumerate(store.words) if (paw & 0x1FF) == load.va9)
        paw, mask = store.words[k]
        alias = (paw >> 9) != load.pa
        cover = (mask & load.mask) == load.mask
        present = store.data_cycle is not None
        maybe = not present and std is not None and std[0] == store.idx
        data = store.data if present else (std[1] if maybe else None)
        want = (1, int(not alias and cover and present), int(not alias and cover and not present),
                int(not alias and not cover), int(alias))
        if maybe and not alias and cover and flags in ((1, 1, 0, 0, 0), (1, 0, 1, 0, 0)):
            want = flags
        where = f"pipe {load.pipe} load t{load.tid} rob {load.rob} word {load.va9:#x} mask {load.mask:#04x}"
        if flags != want or sq["idx"] != store.idx:
            self.fail(cycle, f"{where}: SQ flags {flags} idx {sq['idx']}, model {want} from entry "
                      f"{store.idx} (rob {store.rob}, mask {mask:#04x})")
        if want[1]:
            for j in range(8):
                if load.mask >> j & 1:
                    got = (sq["data"] >> (8 * j)) & 0xFF
                    want_byte = store_bytes(store.va, store.size, data)[j + 8 * k]
                    if got != want_byte:
                        self.fail(cycle, f"{where}: SQ byte {j} {got:#x}, model {want_byte:#x}")
        self.bump(("sq_hit", "sq_wait", "sq_partial", "sq_alias")[[want[1], want[2], want[3], want[4]].index(1)])
        if store.cmt_cycle is not None and not older(store.rob, load.rob):
            self.bump("sq_committed_rob_wrap")
        if store.cmt_cycle is not None:
            self.bump("sq_committed_pick")

    def check_sq_other(self, cycle, load, other, other_idx):
        """A store of another page whose low PPN bits equal the load's must be flagged."""
        where = f"pipe {load.pipe} load t{load.tid} rob {load.rob} word {load.va9:#x} page {load.vpn:#x}"
        sure = any(ppn & 0xFF == load.ppn for _, ppn in load.others)
        maybe = any(ppn & 0xFF == load.ppn for _, ppn in load.others_leaving)
        if load.kill:
            sure = maybe = False
        if other != sure and not maybe:
            self.fail(cycle, f"{where}: other-page flag {other}, model {int(sure)} from "
                      f"{[(s.idx, hex(p)) for s, p in load.others]}")
        if other and other_idx not in {s.idx for s, _ in load.others + load.others_leaving}:
            self.fail(cycle, f"{where}: other-page store {other_idx} is none of the model's")
        if sure:
            self.bump("sq_other_page_synonym")
        elif load.others:
            self.bump("sq_other_page_passed")

    def check_csb_result(self, cycle, load, csb):
        flags = (csb["cand"], csb["hit"], csb["partial"], csb["alias"])
        entry = load.csb_pick
        where = f"pipe {load.pipe} load t{load.tid} rob {load.rob} word {load.va9:#x} mask {load.mask:#04x}"
        if load.kill or entry is None:
            if any(flags):
                self.fail(cycle, f"{where}: CSB flags {flags}, model none")
            return
        if entry.done_cycle is not None and entry.done_cycle < load.e1 and not flags[0]:
            self.bump("csb_freed_dropped")
            return
        word = load.va9 & 7
        alias = (entry.line >> 6) != load.pa
        allowed = []
        for mask in {load.csb_mask_e1, entry.word_mask(word)}:
            cover = (mask & load.mask) == load.mask
            allowed.append((1, int(not alias and cover), int(not alias and not cover), int(alias)))
        if flags not in allowed:
            self.fail(cycle, f"{where}: CSB flags {flags}, model {allowed[0]} from line {entry.line:#x}")
        if entry.idx is None:
            self.bind(cycle, load.tid, entry, csb["idx"])
        elif csb["idx"] != entry.idx:
            self.fail(cycle, f"{where}: CSB index {csb['idx']}, model {entry.idx}")
        if flags[1]:
            for j in range(8):
                if load.mask >> j & 1:
                    got = (csb["data"] >> (8 * j)) & 0xFF
                    want = entry.data[8 * word + j]
                    if got != want:
                        self.fail(cycle, f"{where}: CSB byte {j} {got:#x}, model {want:#x}")
        self.bump(("csb_hit", "csb_partial", "csb_alias")[[flags[1], flags[2], flags[3]].index(1)])

    def take_e1(self, cycle, obs):
        for pipe in range(2):
            if not obs["fwd_e1_valid"] >> pipe & 1:
                continue
            tid, rob, va9, mask, vpn, ppn = obs["fwd_e1"][pipe]
            load = Load(pipe, tid, rob, va9, mask, cycle, vpn, ppn)
            load.sq_pick = self.sq_pick(load, cycle, obs["release_set"])
            if load.sq_pick is not None and load.sq_pick.idx in obs["release_set"]:
                load.sq_ambiguous = True
            load.csb_pick = self.csb_pick(load, cycle)
            if load.csb_pick is not None:
                load.csb_mask_e1 = load.csb_pick.word_mask(va9 & 7)
            self.e1_loads.append(load)

    # End-of-cycle updates
    def apply(self, cycle, obs):
        self.apply_copies(cycle, obs)
        self.apply_drain(cycle, obs)
        self.apply_sq(cycle, obs)
        self.check_liveness(cycle)

    def apply_sq(self, cycle, obs):
        # Store data
        if obs["std"] is not None:
            idx, data = obs["std"]
            store = self.sq.get(idx)
            flushed = store is not None and store.idx in obs["flush_set"]
            if store is not None and not flushed:
                if not obs["sq_data_valid"] or obs["sq_data_idx"] != idx:
                    self.fail(cycle, f"no sq_data pulse for data into entry {idx}")
                if store.data is None:
                    store.data, store.data_cycle = data, cycle
            elif store is None and obs["sq_data_valid"]:
                self.fail(cycle, f"sq_data pulse for invalid entry {idx}")
        elif obs["sq_data_valid"]:
            self.fail(cycle, "sq_data pulse without a data transfer")

        # Address write and walk result
        if obs["aw"] is not None:
            aw = obs["aw"]
            store = self.sq.get(aw["idx"])
            if store is not None and store.idx not in obs["flush_set"]:
                store.va = aw["va"]
                store.addr_cycle = cycle
                store.wake = None
                if aw["fault"]:
                    store.addr, store.fault = "fault", aw["fault"]
                elif aw["miss"]:
                    store.addr, store.miss_high = "miss", aw["miss_high"]
                else:
                    store.addr = "known"
                    store.words = [((aw["ppn0"] << 9) | ((aw["va"] >> 3) & 0x1FF), aw["mask0"])]
                    if aw["two_words"]:
                        word = ((aw["va"] >> 3) + 1) & 0x1FF
                        store.words.append(((aw["ppn1"] << 9) | word, aw["mask1"]))
        for store in self.sq.values():
            if store.wake == "walk" and obs["walk_done"] is not None and obs["walk_done"][0] == store.walk_id:
                store.wake, store.wake_cycle, store.prefault = "woken", cycle, obs["walk_done"][1]
            elif store.wake == "full" and obs["walk_free"]:
                store.wake, store.wake_cycle = "woken", cycle
        if obs["ww"] is not None:
            ww = obs["ww"]
            store = self.sq.get(ww["idx"])
            if store is not None and store.addr == "miss" and store.wake is None:
                if ww["done"]:
                    store.wake, store.wake_cycle, store.prefault = "woken", cycle, ww["fault"]
                elif ww["full"]:
                    store.wake = "full"
                else:
                    store.wake, store.walk_id = "walk", ww["walk_id"]
        if obs["rpl_valid"] and obs["rpl_take"]:
            store = self.sq.get(obs["rpl_sq_idx"])
            store.wake = None
            store.addr = "none"
            self.bump("replay_taken")

        # Commits
        for idx in obs["commits"]:
            store = self.sq.get(idx)
            if store is None:
                self.fail(cycle, f"testbench committed invalid entry {idx}")
            store.cmt_cycle = cycle

        # Releases
        released = obs["release_set"]
        flushed = obs["flush_set"]
        if not flushed <= released:
            self.fail(cycle, f"flushed entries {sorted(flushed - released)} not in sq_release")
        for idx in sorted(released - flushed):
            store = self.sq.get(idx)
            if store is None:
                self.fail(cycle, f"sq_release of invalid entry {idx}")
            if store.cmt_cycle is None:
                self.fail(cycle, f"uncommitted entry {idx} released without a flush")
            if store.op == OP_FENCE:
                self.check_fence_release(cycle, store)
            elif store.op == OP_STORE:
                if store.copied != len(store.lines()):
                    self.fail(cycle, f"entry {idx} released before its copy finished")
                if cycle != store.copy_cycle + 2:
                    self.fail(cycle, f"entry {idx} released {cycle - store.copy_cycle} cycles after its copy")
            else:
                self.fail(cycle, f"committed atomic {idx} released")
        for idx in released:
            self.sq.pop(idx, None)

        # Dispatch
        if obs["disp"] is not None:
            tid, rob, size, op, idx = obs["disp"]
            if idx in self.sq:
                self.fail(cycle, f"testbench dispatched into live entry {idx}")
            self.seq += 1
            self.sq[idx] = Store(idx, tid, rob, op, size, self.seq, cycle)

    def check_fence_release(self, cycle, fence):
        older_left = [s.idx for s in self.sq.values() if s.tid == fence.tid and s.seq < fence.seq]
        if older_left:
            self.fail(cycle, f"fence {fence.idx} released with older entries {older_left}")
        if self.csb_busy[fence.tid]:
            self.fail(cycle, f"fence {fence.idx} released with thread {fence.tid} CSB not empty")
        self.fence_due[cycle + 1] = fence
        self.bump("fence")

    def apply_copies(self, cycle, obs):
        for tid in range(self.threads):
            queue = sorted((s for s in self.sq.values() if s.tid == tid and s.op == OP_STORE
                            and s.cmt_cycle is not None and s.copied < len(s.lines())), key=lambda s: s.seq)
            copy = obs["copies"][tid]
            if copy is None:
                if not queue:
                    self.copy_strikes[tid] = 0
                    continue
                store = queue[0]
                room = len(self.csb[tid]) <= CSB_ENTRIES - 2
                if room and cycle >= store.cmt_cycle + 2 and cycle > self.last_copy[tid]:
                    self.copy_strikes[tid] += 1
                    if self.copy_strikes[tid] > COPY_STRIKES:
                        self.fail(cycle, f"thread {tid} committed store {store.idx} not copied "
                                  f"with CSB room ({len(self.csb[tid])} entries)")
                continue
            self.copy_strikes[tid] = 0
            if not queue:
                self.fail(cycle, f"thread {tid} copy of line {copy:#x} with no committed store waiting")
            store = queue[0]
            if cycle < store.cmt_cycle + 2:
                self.fail(cycle, f"store {store.idx} copied {cycle - store.cmt_cycle} cycles after commit")
            line, words = store.lines()[store.copied]
            if line != copy:
                self.fail(cycle, f"thread {tid} copy of line {copy:#x}, model expects store {store.idx} "
                          f"line {line:#x}")
            self.copy_line(cycle, obs, tid, store, line, words)
            store.copied += 1
            store.copy_cycle = cycle
            self.last_copy[tid] = cycle
            self.bump("copy")

    def copy_line(self, cycle, obs, tid, store, line, words):
        entries = self.csb[tid]
        young = entries[-1] if entries else None
        offered = young is not None and young.idx is not None and obs["drain_valid"] >> tid & 1 \
            and obs["drain_csb_idx"][tid] == young.idx and young.state == "idle"
        if young is not None and young.line == line and young.state in ("idle", "wait") and not offered:
            target = young
            self.bump("merge")
            if young.state == "wait":
                self.bump("merge_into_waiting")
        else:
            live = [e for e in entries if not (e.state == "done" and e.done_cycle <= cycle - 1)]
            if len(live) >= CSB_ENTRIES:
                self.fail(cycle, f"thread {tid} store {store.idx} copied into a full CSB")
            target = CsbEntry(line, cycle)
            entries.append(target)
            if young is not None and young.line == line:
                self.bump("no_merge_draining")
        if self.tracing:
            self.log.info(f"trace {cycle}: copy t{tid} store {store.idx} line {line:#x} into "
                          f"{'merge' if target is young else 'new'} entry (young {young and young.idx} "
                          f"{young and young.state} offered {offered}) csb {[(e.idx, e.state) for e in entries]}")
        for k in words:
            paw, mask = store.words[k]
            base = (paw & 7) * 8
            for j in range(8):
                if mask >> j & 1:
                    target.mask |= 1 << (base + j)
                    target.data[base + j] = store.byte(k, j)

    def apply_drain(self, cycle, obs):
        for tid in range(self.threads):
            entries = self.csb[tid]

            # Take
            if obs["drain_take"] >> tid & 1 and obs["drain_valid"] >> tid & 1:
                head = next((e for e in entries if e.state not in ("sent", "done")), None)
                if head is None or head.idx != obs["drain_csb_idx"][tid]:
                    self.fail(cycle, f"thread {tid} take of entry {obs['drain_csb_idx'][tid]} not the model's offer")
                head.state = "sent"
                self.bump("drain_take")

        # Results
        for kind in ("done", "retry", "error"):
            result = obs[kind]
            if result is None:
                continue
            tid, idx = result[0], result[1]
            entries = self.csb[tid]
            entry = next((e for e in entries if e.idx == idx and e.state != "done"), None)
            if entry is None:
                self.fail(cycle, f"{kind} for thread {tid} CSB entry {idx} that is not live")
            sent = [e for e in entries if e.state == "sent"]
            if kind in ("done", "retry") and (not sent or sent[0] is not entry):
                self.fail(cycle, f"{kind} for thread {tid} entry {idx} out of order")
            if kind == "done" or kind == "error":
                entry.state = "done"
                entry.done_cycle = cycle
                self.csb_free_due[(cycle + 1, tid)] = entry
                self.bump(f"drain_{kind}")
            else:
                mshr = result[2]
                for other in sent:
                    other.state = "idle"
                    other.idle_since = cycle + 1
                if mshr is not None:
                    entry.state, entry.wait_mshr = "wait", mshr
                self.retry_cycle[tid] = cycle
                self.bump("drain_retry_mshr" if mshr is not None else "drain_retry")

        # Fills wake waiting entries
        if obs["fill"] is not None:
            mshr, error = obs["fill"]
            for tid in range(self.threads):
                for entry in self.csb[tid]:
                    if entry.state == "wait" and entry.wait_mshr == mshr and not error:
                        entry.state = "idle"
                        entry.idle_since = cycle + 1

        # Drop entries freed this cycle
        for tid in range(2):
            self.csb[tid] = [e for e in self.csb[tid] if not (e.state == "done" and e.done_cycle <= cycle - 1)]

    def check_liveness(self, cycle):
        for store in self.sq.values():
            if store.completed:
                continue
            if store.op == OP_FENCE and store.cmt_cycle is not None and not self.csb[store.tid] \
                    and not any(s.tid == store.tid and s.seq < store.seq for s in self.sq.values()):
                store.ready_since = cycle if store.ready_since is None else store.ready_since
                if cycle - store.ready_since > COMPLETE_LIMIT:
                    self.fail(cycle, f"fence {store.idx} free to complete since {store.ready_since}")
                continue
            if store.op == OP_STORE and store.addr == "known" and store.data is not None:
                start = max(store.addr_cycle, store.data_cycle)
            elif store.addr == "fault":
                start = store.addr_cycle
            else:
                continue
            if cycle - start > COMPLETE_LIMIT:
                self.fail(cycle, f"entry {store.idx} ready since cycle {start} never completed")
