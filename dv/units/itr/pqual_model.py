"""Cycle model of rft_pqual, from the preamble qualifier chapter."""

from rftmodel.fixed import field, wrap

SLOTS = 4
OFF, SEARCH, ACQ, LOCK = range(4)
FLAG_FREEZE = 2
SUM_W = 14
IDX_MAX = (1 << 11) - 1
GUARD = 4
# The block that finds the tone holds 3/16 to 5/16 of its energy in
# interpolants 0 to 3, and no magnitude above 9/64 of it.
HEAD_LAST = 3
GUARD_END = 20
LIMIT_LEAD = 16
RECIP_SCALE = 95846
GAIN_MAX = 1023

# register fields
CTRL_ENABLE = 0
PRE_QUAL_EN = 0
PRE_LEN = 4
PRE_DET_BLOCKS = 14
PRE_ACQ_LEN = 16
PRE_AMP = 24
PRE_SEARCH_WIN = 0


def recip(index):
    """Reciprocal table of the zero-gain start."""
    divisor = 32 + index
    return (2 * RECIP_SCALE + divisor) // (2 * divisor)


def sector_of(i_sum, q_sum):
    """Tone phase sector s (22.5 degrees) of a block's I and Q."""
    ai, aq = abs(i_sum), abs(q_sum)
    fold = (256 * ai > 51 * aq) + (256 * ai > 171 * aq) + (171 * ai >= 256 * aq) + (51 * ai >= 256 * aq)
    if i_sum >= 0 and q_sum >= 0:
        return fold
    if i_sum >= 0:
        return 8 - fold
    if q_sum < 0:
        return 8 + fold
    return (16 - fold) % 16


class Position:
    """Ring state of one slot position."""

    def __init__(self):
        self.st = OFF
        self.was_on = False
        self.pos = 0
        self.nq = 0
        self.i = 0
        self.q = 0
        self.e = 0
        self.bfrz = False
        self.n = 0
        self.m = 0
        self.xprev = 0
        self.fprev = False
        self.mdone = False
        self.ended = False
        self.sector = 0
        # gain errors of the last three interpolants, oldest first
        self.gq = [None, None, None]
        # tone search window: blocks counted and TONE_MISS
        self.win = 0
        self.tmiss = False
        # energy of the block's first four interpolants
        self.head = 0
        # largest magnitude of the block so far
        self.peak = 0
        # pull-in test: the last block was pulled in, the fine gear is on
        self.pull = False
        self.fine = False


class Qualifier:
    """rft_pqual for one lane; outputs are kept per cycle in self.trace."""

    def __init__(self, stim, tracks_per_lane, freq_at):
        self.stim = stim
        self.tpl = tracks_per_lane
        self.freq_at = freq_at
        self.ring = [Position() for _ in range(SLOTS)]
        self.regs = {"search": 0, "acq": 0, "lock": 0, "gain_load": 0, "gain": [0] * SLOTS,
                     "gerr": (0, 0, 0), "terr": (0, 0, 0, 0), "step": (0, 0), "mark": 0,
                     "miss": 0, "tone_miss": 0}
        self.arm_pend = 0
        self.writes = {}
        self.trace = {}

    def _schedule(self, cycle, name, value):
        self.writes.setdefault(cycle, []).append((name, value))

    def begin_cycle(self, cycle):
        """Register values seen in this cycle."""
        regs = self.regs
        regs["gain_load"] = 0
        regs["miss"] = 0
        pulses = {"gain_load", "step"}
        seen = set()
        for name, value in self.writes.pop(cycle, []):
            seen.add(name)
            if name in ("search", "acq", "lock", "mark", "tone_miss"):
                slot, bit = value
                regs[name] = (regs[name] & ~(1 << slot)) | (int(bit) << slot)
            elif name == "gain":
                slot, gain = value
                regs["gain"][slot] = gain
                regs["gain_load"] |= 1 << slot
            elif name == "miss":
                regs["miss"] |= value
            else:
                regs[name] = value
        for name in pulses - seen:
            if name == "step":
                regs["step"] = (0, regs["step"][1])
        self.trace[cycle] = {key: (list(value) if isinstance(value, list) else value)
                             for key, value in regs.items()}
        return regs

    def step(self, cycle, word, itr_track):
        """Stage A of the slot at the input, and the block decision of its stages B to D."""
        stim = self.stim
        regs = self.regs
        valid, sample, flags = word
        slot = itr_track
        sel = slot < self.tpl
        position = self.ring[cycle % SLOTS]

        arm_pend_now = self.arm_pend
        arm_pulse = int(stim.sector_arm[cycle])
        self.arm_pend = arm_pulse | (arm_pend_now & ~((1 << slot) if sel else 0))

        if sel:
            on = bool((stim.ctrl[slot, cycle] >> CTRL_ENABLE) & 1 and
                      (stim.pre_cfg[slot, cycle] >> PRE_QUAL_EN) & 1)
            cfg = int(stim.pre_cfg[slot, cycle])
            arm_pend_a = bool((arm_pend_now >> slot) & 1)
            mark_a = bool((regs["mark"] >> slot) & 1)
        else:
            on, cfg, arm_pend_a, mark_a = False, 0, False, False
        length = field(cfg, PRE_LEN, 10)
        nblk = field(cfg, PRE_DET_BLOCKS, 2)
        acq_len = field(cfg, PRE_ACQ_LEN, 8)
        amp = field(cfg, PRE_AMP, 8)

        arm = on and (arm_pend_a or not position.was_on)
        st0 = OFF if not on else (SEARCH if arm else position.st)
        clear = not on or arm
        p = position
        pos0 = 0 if clear else p.pos
        i0 = 0 if clear else p.i
        q0 = 0 if clear else p.q
        e0 = 0 if clear else p.e
        bfrz0 = False if clear else p.bfrz
        nq0 = 0 if clear else p.nq
        n0 = 0 if clear else p.n
        mdone0 = False if clear else p.mdone
        ended0 = False if clear else p.ended
        gq0 = [None, None, None] if clear else list(p.gq)
        mark0 = False if clear else mark_a
        win0 = 0 if clear else p.win
        tmiss0 = False if arm else p.tmiss
        head0 = 0 if clear else p.head
        pull0 = False if clear else p.pull
        fine0 = False if clear else p.fine

        x = wrap(sample, 10)
        frz = bool(flags & FLAG_FREEZE)
        search = valid and st0 == SEARCH
        phase = pos0 & 3
        i_add = 0 if phase & 1 else (-x if phase == 2 else x)
        q_add = 0 if not phase & 1 else (-x if phase == 3 else x)
        i_sum = wrap(i0 + i_add, SUM_W)
        q_sum = wrap(q0 + q_add, SUM_W)
        e_sum = (e0 + abs(x)) & ((1 << SUM_W) - 1)
        bfrz_sum = bfrz0 or frz
        blk_end = search and pos0 == 15
        peak0 = 0 if clear else p.peak
        peak_sum = abs(x) if pos0 == 0 else max(peak0, abs(x))

        nblk16 = 16 * (nblk + 1)
        err_first = nblk16 + GUARD
        test_first = nblk16 + GUARD_END
        gear_n = nblk16 + 4 * acq_len
        limit_n = length + LIMIT_LEAD
        count = valid and st0 in (ACQ, LOCK)
        pat = (n0 + p.m) & 3
        dnew = pat < 2
        dold = pat in (1, 2)
        terr_full = (x if dold else -x) - (p.xprev if dnew else -p.xprev)
        # quarters, rounded half to even
        terr_q = wrap((terr_full >> 2) + ((terr_full >> 1) & 1 & (terr_full | (terr_full >> 2))),
                      12)
        dx = x if dnew else -x
        gerr_full = dx - amp
        gerr_q = wrap((gerr_full >> 2) + ((gerr_full >> 1) & 1 & (gerr_full | (gerr_full >> 2))),
                      11)
        in_acq = count and st0 == ACQ
        gone = in_acq and n0 >= test_first and not frz and dx < (amp >> 2)
        limit = in_acq and n0 >= limit_n
        to_lock = gone or limit
        err = in_acq and n0 >= err_first and not to_lock

        # pull-in test on the sums of the block before, held in I and Q
        blk_start = in_acq and n0 & 15 == 0 and n0 >= err_first
        pulled = not bfrz0 and abs(i0) <= amp >> 1 and abs(q0) <= amp >> 2
        pull_next = pulled if blk_start else pull0
        fine_set = fine0 or (blk_start and pull0 and pulled)
        fine = fine_set or n0 >= gear_n
        terr = terr_q if fine else wrap(terr_full, 12)
        gerr = gerr_q if fine else wrap(gerr_full, 11)
        tsum = wrap((0 if blk_start else i0) + (terr_q if err else 0), SUM_W)
        gsum = wrap((0 if blk_start else q0) + (gerr_q if err else 0), SUM_W)
        sfrz = (not blk_start and bfrz0) or (err and frz)
        ended_now = ended0 or to_lock
        mark_set = count and not mdone0 and not mark0 and (
            (ended_now and pat == ((length + 3) & 3)) or limit)
        mark_clear = valid and mark0

        self._schedule(cycle + 1, "terr", (int(err), slot, terr if err else 0, int(err and (frz or p.fprev))))
        send = in_acq and not to_lock and gq0[0] is not None
        self._schedule(cycle + 1, "gerr", (int(send), slot, gq0[0] if send else 0))
        if in_acq and to_lock:
            gq0 = [None, None, None]
        elif in_acq:
            gq0 = gq0[1:] + [gerr if err and not frz else None]
        if sel:
            self._schedule(cycle + 1, "mark", (slot, (mark0 and not mark_clear) or mark_set))

        # next ring state
        p.st = LOCK if to_lock else st0
        p.was_on = on
        p.pos = (pos0 + 1) & 15 if search else pos0
        p.nq = nq0
        if blk_end:
            p.i, p.q = 0, 0
        elif search:
            p.i, p.q = i_sum, q_sum
        elif in_acq:
            p.i, p.q = tsum, gsum
        else:
            p.i, p.q = i0, q0
        p.e = 0 if blk_end else (e_sum if search else e0)
        if in_acq:
            p.bfrz = sfrz
        else:
            p.bfrz = not blk_end and (bfrz_sum if search else bfrz0)
        p.pull = pull_next
        p.fine = fine_set
        p.n = (n0 if n0 == IDX_MAX else n0 + 1) if count else n0
        p.xprev = x if valid else p.xprev
        p.fprev = frz if valid else p.fprev
        p.mdone = mdone0 or mark_clear
        p.ended = ended_now
        p.gq = gq0
        p.win = win0
        p.tmiss = tmiss0
        p.head = e_sum if search and pos0 == HEAD_LAST else head0
        p.peak = peak_sum if search else peak0

        # block decision in stage D
        detect = False
        if blk_end:
            ai, aq = abs(i_sum), abs(q_sum)
            high, low = (ai, aq) if ai >= aq else (aq, ai)
            mag = high + ((3 * low) >> 3)
            qualify = 2 * mag >= e_sum and mag >= 2 * amp and mag > 0 and not bfrz_sum
            sector = sector_of(i_sum, q_sum)
            k = (2 - sector) & 3
            m_new = ((sector + k - 2) & 15) >> 2
            steady = p.nq == 0 or (sector - p.sector) % 16 in (15, 0, 1)
            last = p.nq == nblk
            even = 3 * e_sum <= 16 * head0 <= 5 * e_sum and 64 * peak_sum <= 9 * e_sum
            if qualify:
                p.sector = sector
            if qualify and steady and last and even:
                detect = True
                p.st = ACQ
                p.nq = 0
                p.n = nblk16
                p.m = m_new
            elif qualify and steady:
                p.nq = p.nq if last else (p.nq + 1) & 3
            elif qualify:
                p.nq = 1
            else:
                p.nq = 0
        # tone search window, with WINDOW read in stage D
        if blk_end:
            window = field(int(stim.pre_search[slot, cycle + 3]), PRE_SEARCH_WIN, 12) if sel else 0
            counted = not detect
            miss = counted and window != 0 and p.win + 1 >= window
            p.win = 0 if detect or miss else p.win + 1
            p.tmiss = not detect and (p.tmiss or miss)
            if miss:
                self._schedule(cycle + 4, "miss", 1 << slot)
        if sel:
            for name, state in (("search", SEARCH), ("acq", ACQ), ("lock", LOCK)):
                self._schedule(cycle + 4, name, (slot, p.st == state))
            self._schedule(cycle + 4, "tone_miss", (slot, p.tmiss))
        if detect:
            period = self.freq_at(slot, cycle + 3)
            self._schedule(cycle + 4, "step", (1 << slot, (k * period) >> 2))
            g0 = int(stim.gain_state[slot, cycle + 3]) & 0x3FF
            log = mag.bit_length() - 1
            index = ((mag << 5) >> log) & 31
            gain = min(GAIN_MAX, (g0 * amp * recip(index)) >> (log + 8))
            self._schedule(cycle + 6, "gain", (slot, gain))
        return detect
