#!/usr/bin/env python3
"""Generate the vectors of one top-level error, abort, watchdog or ECC test."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_top as top  # noqa: E402

model = top.model
Job = top.Job

RESP_SLVERR = 2
RESP_DECERR = 3
CAUSE_OF_RESP = {RESP_SLVERR: model.CAUSE_SLVERR, RESP_DECERR: model.CAUSE_DECERR}
STREAMS = ("left", "right", "lmesh", "rmesh")
WRITES = ("map", "hist")
BOUNDARY = 256

# RAM instances the testbench can flip bits in, numbered as in tb_top
FLIP_TARGETS = {"rect": 0, "cost": 1, "pbuf": 2, "rowmin": 3, "post": 4}
# Granule 1 of the post row array, kept out of the campaign draws so that
# they stay as they were
ECC_ONLY_TARGETS = {"post_hi": 5}

# Mesh node RAMs, granule 0, also out of the campaign draws. A 128-wide job
# writes two beats per node row, so a skip of 2 puts the flip into the first
# word of node row 1.
MESH_TARGETS = {"mesh_l": 6, "mesh_r": 7}
MESH_SKIPS = {"mesh_l": 2, "mesh_r": 2}
ECC_ONLY_TARGETS.update(MESH_TARGETS)
# Histogram bins, also outside the campaign draws
ECC_ONLY_TARGETS["hist"] = 8
# Right line cache, bank 0, also outside the campaign draws
ECC_ONLY_TARGETS["rect_r"] = 9
# Record buffers of lanes 0 and 1 (eight-path jobs only)
ECC_ONLY_TARGETS["rec_a"] = 10
ECC_ONLY_TARGETS["rec_b"] = 11

# Error ranges that answer reads or writes only
ERROR_READS = 1
ERROR_WRITES = 2

# S_WORD bit that an eight-path job ended by an event or with an
# uncorrectable record buffer error may have set or clear
REC_MISMATCH_BIT = 1 << 14
# and the bit that a 384-level job ended by an event may have set or clear
GUIDE_MISMATCH_BIT = 1 << 17

# Watchdog limits around the end of the reference's reverse pass, and the
# waits from the start to an abort before that end, of the switch case. The
# abort write reaches the engine a few cycles after its wait, and copies of
# the same job end their reverse pass up to about six cycles apart, so both
# sweeps are wider than the two cycles of the switch and run twice.
SWITCH_WATCHDOG_DELTAS = tuple(range(-8, 3)) * 2
SWITCH_ABORT_DELTAS = tuple(range(-16, 0)) * 2

# Interrupt and status bits
IRQ_DONE_ERROR = 0x3
IRQ_ERROR = 0x2
IRQ_FATAL = 0x4
STATUS_BUSY_IDLE_HALTED = 0x7
STATUS_HALTED = 0x4


def status_word(tag, cause, corrupt=0, aborted=0, eight=0, coarse=0):
    status = model.Status(tag, cause, corrupt, aborted)
    if eight:
        status.eight_path = 1
    if coarse:
        status.coarse_fine = 1
    return status.word


def aligned_inside(low, high):
    """First 256-byte aligned address with a whole beat in [low, high)."""
    address = (low + BOUNDARY - 1) // BOUNDARY * BOUNDARY
    if address + model.BEAT_BYTES > high:
        raise SystemExit(f"no aligned beat in {low:#x}..{high:#x}")
    return address


class Plan:
    """Jobs, the APB script that drives them and the testbench check list."""

    def __init__(self, seed, features="none"):
        self.seed = seed
        self.features = features
        self.feature_rng = np.random.default_rng(seed + 5000)
        self.rng = np.random.default_rng(seed)
        self.allocator = top.Allocator(self.rng)
        self.memory = model.Memory()
        self.number = 0
        self.descs = {}
        self.outcome = {}
        self.script = []
        self.checks = []
        self.errors = []
        self.errors_dir = []
        self.flips = []
        self.races = []
        self.final = []

    # Jobs
    def job(self, tag, width, height, groups=1, dmin=0, **fields):
        if self.features == "all":
            fields = {**top.with_features(self.feature_rng, top.ALL_FEATURES), **fields}
        elif self.features == "random":
            fields = {**top.random_features(self.feature_rng), **fields}
        lmesh = fields.pop("lmesh", "identity")
        rmesh = fields.pop("rmesh", "identity")
        job = Job(tag, width, height, groups=groups, dmin=dmin, lmesh=lmesh, rmesh=rmesh, **fields)
        desc = top.build_desc(job, self.rng, self.allocator, self.memory)
        top.place_inputs(job, desc, self.memory, self.seed * 101 + self.number)
        self.number += 1
        self.descs[tag] = desc
        return desc

    def clone(self, desc, tag, **changes):
        """Same inputs and the same map and histogram alignment, so the
        engine sees the same traffic."""
        copy = desc.copy(tag=tag, **changes)
        map_size = desc.map_stride * (desc.height - 1) + 2 * desc.width
        area = self.allocator.take(map_size + BOUNDARY)
        copy.map_base = area + (desc.map_base - area) % BOUNDARY
        self.memory.write(copy.map_base, self.rng.integers(0, 256, map_size, dtype=np.uint8).tobytes())
        area = self.allocator.take(model.HIST_BYTES + BOUNDARY)
        copy.hist_base = area + (desc.hist_base - area) % BOUNDARY
        self.memory.write(copy.hist_base,
                          self.rng.integers(0, 256, model.HIST_BYTES, dtype=np.uint8).tobytes())
        self.descs[tag] = copy
        return copy

    # Events
    def read_error(self, desc, stream, resp, row=None):
        """One failing beat in a row of a read stream, which is then the
        first failing beat."""
        base = getattr(desc, stream + "_base")
        stride = getattr(desc, stream + "_stride")
        if stream in ("lmesh", "rmesh"):
            rows, _ = model.mesh_dims(desc)
            row = rows - 1 if row is None else row
            beat = 0
        else:
            row = desc.height // 2 if row is None else row
            beat = (desc.width // model.BEAT_BYTES) // 2
        address = base + row * stride + beat * model.BEAT_BYTES
        self.errors.append((address, model.BEAT_BYTES, resp))
        return address

    def write_error(self, desc, region, resp, row=None):
        """One failing beat on a 256-byte boundary, so the burst that holds it
        starts there whatever the engine's burst lengths are. Region hist_last
        fails the first beat of the histogram's last burst."""
        if region == "map":
            row = desc.height // 2 if row is None else row
            low = desc.map_base + row * desc.map_stride
            address = aligned_inside(low, low + 2 * desc.width)
        elif region == "hist_last":
            last = desc.hist_base + model.HIST_BYTES - model.BEAT_BYTES
            address = max(desc.hist_base, last // BOUNDARY * BOUNDARY)
        else:
            address = aligned_inside(desc.hist_base + BOUNDARY // 2, desc.hist_base + model.HIST_BYTES)
        self.errors.append((address, model.BEAT_BYTES, resp))
        return address

    def record_error(self, desc, resp, x, y, write):
        """One failing record beat, on a read or a write only. A write fails
        as its whole burst, which starts 16 records before x."""
        x = x // 16 * 16 if write else x
        address = top.record_address(desc, x, y)
        self.errors_dir.append((address, model.BEAT_BYTES, resp, ERROR_WRITES if write else ERROR_READS))
        return address

    def guide_error(self, desc, resp, row, write, last=False):
        """One failing guide beat, on a read or a write only. It sits on a
        256-byte boundary of guide row row (the last one of the row with
        last), so a failing write is the whole burst that starts there."""
        low = desc.scratch_base + row * desc.scratch_stride
        if last:
            address = low + (desc.width - 1) // BOUNDARY * BOUNDARY
        else:
            address = aligned_inside(low, low + desc.width)
        self.errors_dir.append((address, model.BEAT_BYTES, resp, ERROR_WRITES if write else ERROR_READS))
        return address

    def flip(self, desc, target, bits, skip):
        number = FLIP_TARGETS.get(target, ECC_ONLY_TARGETS.get(target))
        self.flips.append((desc.tag, number, bits, skip))

    # Script pieces
    def push(self, desc):
        for address, value in sorted(model.desc_registers(desc).items()):
            self.script.append(f"w {address:03x} {value:08x}")
        self.script.append("w 0a0 00000001")

    def status(self, desc, cause, err_addr=0, corrupt=0, aborted=0, check_crc=False, log=True):
        """Waits for the job's status, compares and pops it, and checks the
        interrupt and the error log."""
        eight = top.is_eight(desc)
        coarse = top.is_coarse(desc)
        word = status_word(desc.tag, cause, corrupt, aborted, eight, coarse)
        free = 0
        if cause != model.CAUSE_OK or corrupt:
            free = (REC_MISMATCH_BIT if eight else 0) | (GUIDE_MISMATCH_BIT if coarse else 0)
        if free:
            self.script.append(f"statusm {word:08x} {0xFFFFFFFF ^ free:08x} {err_addr:08x}")
        else:
            self.script.append(f"status {word:08x} {err_addr:08x}")
        if check_crc:
            self.outcome[desc.tag] = "ok"
            self.script.append(f"crc {desc.tag}")
        self.script.append("w 118 00000001")
        if not log:
            return
        bad = cause != model.CAUSE_OK or corrupt
        self.script.append(f"r 014 {IRQ_ERROR:08x} {IRQ_ERROR if bad else 0:08x}")
        self.script.append(f"w 014 {IRQ_DONE_ERROR:08x}")
        if cause != model.CAUSE_OK:
            log_word = 1 << 31 | desc.tag << 8 | cause
            self.script.append(f"r 020 ffffffff {log_word:08x}")
            self.script.append(f"r 024 ffffffff {err_addr:08x}")
            self.script.append("w 028 00000001")
        else:
            self.script.append("r 020 80000000 00000000")

    def started(self, desc, cause, outcome=None):
        """A job that starts, in start order."""
        self.checks.append(("start", desc.tag))
        self.checks.append(("status", desc.tag, cause))
        if outcome:
            self.outcome[desc.tag] = outcome

    def follower(self, tag):
        """The job that must run bit-exact after the events, through the C driver."""
        extra = dict(top.ALL_FEATURES) if self.features != "none" else {}
        desc = self.job(tag, 64, 8, groups=1, **extra)
        self.started(desc, model.CAUSE_OK, "ok")
        self.final.append(desc)
        return desc

    # Output
    def write(self, out):
        os.makedirs(out, exist_ok=True)
        self.memory.to_hex(os.path.join(out, "mem.hex"))
        final = self.memory.copy()
        results = {}
        for tag, desc in self.descs.items():
            if self.outcome.get(tag) in ("ok", "race"):
                features = top.coarse_features() if top.is_coarse(desc) else model.FEATURES_ALL
                results[tag] = model.run_job(desc, final, features=features)
                if results[tag].status.cause != model.CAUSE_OK:
                    raise SystemExit(f"job {tag}: the model gives cause {results[tag].status.cause}")

        expect = model.Memory()
        offset = 0
        lines = []
        for entry in self.checks:
            if entry[0] == "start":
                lines.append(top.start_line(self.descs[entry[1]]))
                lines += top.eight_lines(self.descs[entry[1]])
                lines += top.coarse_lines(self.descs[entry[1]])
            else:
                lines.append(f"status {entry[1]} {entry[2]}")
        for tag in self.races:
            lines.append(f"race {tag}")
        for tag, desc in self.descs.items():
            if tag not in results:
                continue
            low, high = top.region_span(desc.map_base, desc.map_stride, desc.height, 2 * desc.width)
            expect.write(offset, final.read(low, high - low))
            lines.append(f"map {tag} {low} {desc.map_stride} {desc.width} {desc.height} {offset}")
            offset = (offset + high - low + 15) // 16 * 16
            expect.write(offset, final.read(desc.hist_base, model.HIST_BYTES))
            lines.append(f"hist {tag} {desc.hist_base} {offset}")
            offset += model.HIST_BYTES
            if top.is_eight(desc):
                low, high = top.region_span(desc.scratch_base, desc.scratch_stride, desc.height,
                                            top.RECORD_BYTES * desc.width)
                expect.write(offset, final.read(low, high - low))
                lines.append(f"rec {tag} {low} {desc.scratch_stride} {desc.width} {desc.height} {offset}")
                offset = (offset + high - low + 15) // 16 * 16
            if top.is_coarse(desc):
                low, high = top.guide_span(desc)
                expect.write(offset, final.read(low, high - low))
                lines.append(f"guide {tag} {low} {desc.scratch_stride} {desc.width // 2} "
                             f"{desc.height // 2} {offset}")
                offset = (offset + high - low + 15) // 16 * 16
        if offset > top.EXPECT_BYTES:
            raise SystemExit(f"expected data needs {offset} bytes")
        for address, size, resp in self.errors:
            lines.append(f"error {address} {size} {resp}")
        for address, size, resp, direction in self.errors_dir:
            lines.append(f"error_dir {address} {size} {resp} {direction}")
        for tag, target, bits, skip in self.flips:
            lines.append(f"ecc {tag} {target} {bits} {skip}")
        expect.to_hex(os.path.join(out, "expect.hex"))
        with open(os.path.join(out, "checks.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines) + "\n")

        # Signatures go into the script once the model has given them
        script = []
        for line in self.script:
            if line.startswith("crc "):
                result = results[int(line.split()[1])]
                script.append(f"r 108 ffffffff {result.crc_left:08x}")
                script.append(f"r 10c ffffffff {result.crc_right:08x}")
                script.append(f"r 110 ffffffff {result.crc_map:08x}")
            elif line.startswith("abort_take "):
                words = line.split()
                crcs = []
                for tag in (int(words[1], 16), int(words[2], 16)):
                    result = results[tag]
                    crcs += [f"{result.crc_left:08x}", f"{result.crc_right:08x}", f"{result.crc_map:08x}"]
                script.append(" ".join([line] + crcs))
            elif line.startswith("abort_race "):
                words = line.split()
                result = results[int(words[1], 16)]
                script.append(f"{line} {result.crc_left:08x} {result.crc_right:08x} {result.crc_map:08x}")
            else:
                script.append(line)
        with open(os.path.join(out, "pre.apb"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(script) + "\n")

        job_text = []
        for desc in self.final:
            job_text += top.job_lines(desc, results[desc.tag])
        with open(os.path.join(out, "jobs.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(job_text) + "\n")


# Cases
def case_bus_error(plan, where):
    """SLVERR then DECERR on one stream or write region, both queued with a
    clean job behind them."""
    victims = []
    for number, resp in enumerate((RESP_SLVERR, RESP_DECERR)):
        tag = 0x10 + number
        height = 40 if where in ("lmesh", "rmesh") else 16
        desc = plan.job(tag, 128, height, groups=2, dmin=2)
        if where in STREAMS:
            address = plan.read_error(desc, where, resp)
        else:
            address = plan.write_error(desc, where, resp)
        victims.append((desc, CAUSE_OF_RESP[resp], address))
    clean = plan.job(0x12, 96, 12, groups=1)
    for desc, _, _ in victims:
        plan.push(desc)
    plan.push(clean)
    for desc, cause, address in victims:
        plan.started(desc, cause)
        plan.status(desc, cause, address)
    plan.started(clean, model.CAUSE_OK)
    plan.status(clean, model.CAUSE_OK, check_crc=True)


def case_watchdog(plan):
    """A reference run gives the job's length, then the same job runs with a
    limit of half of it, just above it and just below it."""
    reference = plan.job(0x20, 128, 16, groups=2)
    clones = [
        (plan.clone(reference, 0x21), 1, 2, 0, model.CAUSE_WATCHDOG),
        (plan.clone(reference, 0x22), 1, 1, 16, model.CAUSE_OK),
        (plan.clone(reference, 0x23), 1, 1, -32, model.CAUSE_WATCHDOG),
    ]
    plan.push(reference)
    plan.started(reference, model.CAUSE_OK, "ok")
    plan.script.append(f"status {status_word(reference.tag, model.CAUSE_OK):08x} 00000000")
    plan.script.append(f"crc {reference.tag}")

    # The reference status stays at the head of the queue while the limits
    # are taken from its S_CYCLES. The same job does not take exactly the same
    # time again (the slot phase and the queue differ), so the limits keep 16
    # and 32 cycles away from the reference length.
    for desc, numerator, denominator, delta, _ in clones:
        for address, value in sorted(model.desc_registers(desc).items()):
            if address != 0x094:
                plan.script.append(f"w {address:03x} {value:08x}")
        plan.script.append(f"w_cycles 094 {numerator} {denominator} {delta}")
        plan.script.append("w 0a0 00000001")
    plan.script.append("w 118 00000001")
    for desc, _, _, _, cause in clones:
        plan.started(desc, cause)
        plan.status(desc, cause, check_crc=cause == model.CAUSE_OK, log=False)
    log_word = 1 << 31 | clones[0][0].tag << 8 | model.CAUSE_WATCHDOG
    plan.script.append(f"r 020 ffffffff {log_word:08x}")
    plan.script.append(f"r 014 {IRQ_ERROR:08x} {IRQ_ERROR:08x}")


def case_watchdog_sweep(plan):
    """Twelve watchdog limits one cycle apart around half of a three-group
    job. With no memory latency the drain is short, so the clear moves with
    the limit and meets groups of both lanes in different stages of
    cnk_sgm. The clean job of each batch after the first follows three
    killed ones and is checked against the model."""
    reference = plan.job(0x40, 128, 16, groups=3)
    for batch in range(4):
        clean = reference if batch == 0 else plan.clone(reference, 0x40 + 4 * batch)
        killed = [plan.clone(reference, 0x41 + 4 * batch + index) for index in range(3)]
        plan.push(clean)
        plan.started(clean, model.CAUSE_OK, "ok")
        plan.script.append(f"status {status_word(clean.tag, model.CAUSE_OK):08x} 00000000")
        plan.script.append(f"crc {clean.tag}")

        # The limits are taken from the clean job's S_CYCLES while its status
        # is still at the head of the queue
        for index, desc in enumerate(killed):
            for address, value in sorted(model.desc_registers(desc).items()):
                if address != 0x094:
                    plan.script.append(f"w {address:03x} {value:08x}")
            plan.script.append(f"w_cycles 094 1 2 {3 * batch + index}")
            plan.script.append("w 0a0 00000001")
        plan.script.append("w 118 00000001")
        for desc in killed:
            plan.started(desc, model.CAUSE_WATCHDOG)
            plan.status(desc, model.CAUSE_WATCHDOG, log=False)
    log_word = 1 << 31 | 0x41 << 8 | model.CAUSE_WATCHDOG
    plan.script.append(f"r 020 ffffffff {log_word:08x}")
    plan.script.append(f"r 014 {IRQ_ERROR:08x} {IRQ_ERROR:08x}")


def case_abort(plan):
    """Aborts in the read phase, in the write phase and with a tag that does
    not run, and an abort written while idle."""
    reads = plan.job(0x30, 128, 16, groups=2)
    writes = plan.job(0x31, 128, 16, groups=1, dmin=4)
    wrong = plan.job(0x32, 96, 16, groups=2)
    plan.script.append("w 01c 00000030")
    plan.script.append("wait 40")
    for desc in (reads, writes, wrong):
        plan.push(desc)
    plan.script.append("wait_job 30 reads")
    plan.script.append("w 01c 00000030")
    plan.started(reads, model.CAUSE_ABORT)
    plan.status(reads, model.CAUSE_ABORT, aborted=1)
    plan.script.append("wait_job 31 writes")
    plan.script.append("w 01c 00000031")
    plan.started(writes, model.CAUSE_ABORT)
    plan.status(writes, model.CAUSE_ABORT, aborted=1)
    plan.script.append("wait_job 32 writes")
    plan.script.append("w 01c 00000077")
    plan.script.append("w 01c 00000031")
    plan.started(wrong, model.CAUSE_OK)
    plan.status(wrong, model.CAUSE_OK, check_crc=True)

    # An abort during the drain of a read error keeps the cause and sets ABORTED
    draining = plan.job(0x33, 128, 16, groups=1)
    address = plan.read_error(draining, "left", RESP_SLVERR)
    plan.push(draining)
    plan.script.append("wait_job 33 event")
    plan.script.append("w 01c 00000033")
    plan.started(draining, model.CAUSE_SLVERR)
    plan.status(draining, model.CAUSE_SLVERR, address, aborted=1)


# Offsets of the abort from the cycle in which the raced job pushes its
# status when it completes, learned from a first job
RACE_OFFSETS = (-5, -4, -3, -2, -1, 0, 1, 2, 5)


def case_abort_race(plan):
    """An abort from five cycles before to five cycles after the status
    push of the job's completion, with the next job queued behind it. Up to
    and including the push cycle the abort wins, later it is ignored."""
    learner = plan.job(0x3E, 64, 8, groups=1)
    plan.push(learner)
    plan.started(learner, model.CAUSE_OK, "ok")
    plan.script.append(f"race_learn {learner.tag:02x}")
    plan.status(learner, model.CAUSE_OK, check_crc=True)
    for index, offset in enumerate(RACE_OFFSETS):
        tag = 0x40 + 2 * index
        raced = plan.job(tag, 64, 8, groups=1)
        after = plan.job(tag + 1, 64, 6, groups=1, dmin=3)
        plan.push(raced)
        plan.push(after)
        plan.started(raced, model.CAUSE_OK, "race")
        plan.races.append(tag)
        plan.script.append(f"abort_race {tag:02x} {offset}")
        plan.script.append("w 014 00000003")
        plan.script.append("w 028 00000001")
        plan.started(after, model.CAUSE_OK)
        plan.status(after, model.CAUSE_OK, check_crc=True)
    plan.script.append("abort_race_hits")


def case_abort_aw_hold(plan):
    """An abort while AWREADY is held low and W beats are taken."""
    victim = plan.job(0x50, 128, 16, groups=1)
    after = plan.job(0x51, 96, 8, groups=2)
    plan.push(victim)
    plan.push(after)
    plan.script.append("wait_job 50 started")
    plan.script.append("hold_aw")
    plan.script.append("wait_wbeats 8")
    plan.script.append("w 01c 00000050")
    plan.script.append("wait c8")
    plan.script.append("release_aw")
    plan.started(victim, model.CAUSE_ABORT)
    plan.status(victim, model.CAUSE_ABORT, aborted=1)
    plan.started(after, model.CAUSE_OK)
    plan.status(after, model.CAUSE_OK, check_crc=True)


def case_drain_timeout(plan):
    """A read that is never answered: the drain times out, the engine halts
    and every queued or later job is removed with NOT_STARTED."""
    # Taller than the line cache, so source rows are read while the map is written
    victim = plan.job(0x60, 96, 80, groups=1)
    queued = [plan.job(0x61 + index, 64, 8) for index in range(4)]
    late = plan.job(0x65, 64, 8)
    plan.push(victim)
    plan.script.append("wait_job 60 started")
    for desc in queued:
        plan.push(desc)
    plan.script.append("wait_job 60 traffic")
    plan.script.append("hold_r")
    plan.script.append("w 01c 00000060")
    plan.started(victim, model.CAUSE_DRAIN_TIMEOUT)
    plan.script.append(f"status {status_word(0x60, model.CAUSE_DRAIN_TIMEOUT, aborted=1):08x} 00000000")
    plan.script.append(f"r 010 {STATUS_BUSY_IDLE_HALTED:08x} {STATUS_HALTED:08x}")
    plan.script.append(f"r 014 {IRQ_FATAL | IRQ_ERROR:08x} {IRQ_FATAL | IRQ_ERROR:08x}")
    plan.script.append("w 118 00000001")
    for desc in queued:
        plan.checks.append(("status", desc.tag, model.CAUSE_NOT_STARTED))
        plan.script.append(f"status {status_word(desc.tag, model.CAUSE_NOT_STARTED):08x} 00000000")
        plan.script.append("w 118 00000001")
    plan.script.append("w 00c 00000001")
    plan.push(late)
    plan.checks.append(("status", late.tag, model.CAUSE_NOT_STARTED))
    plan.script.append(f"status {status_word(late.tag, model.CAUSE_NOT_STARTED):08x} 00000000")
    plan.script.append("w 118 00000001")
    plan.script.append("wait 100")
    plan.script.append("r 100 ffffffff 00000000")
    plan.script.append(f"r 010 00000777 {STATUS_HALTED:08x}")
    log_word = 1 << 31 | victim.tag << 8 | model.CAUSE_DRAIN_TIMEOUT
    plan.script.append(f"r 020 ffffffff {log_word:08x}")
    plan.script.append("reset_all")


def case_stop_reset(plan):
    """Stop, abort, wait for idle and reset the engine alone with two jobs
    queued: neither starts, and the memory keeps no stale response."""
    victim = plan.job(0x70, 96, 80, groups=1)
    queued = [plan.job(0x71, 64, 8), plan.job(0x72, 64, 8)]
    plan.push(victim)
    plan.script.append("wait_job 70 started")
    for desc in queued:
        plan.push(desc)
    plan.script.append("wait_job 70 traffic")
    plan.script.append("w 00c 00000001")
    plan.script.append("w 01c 00000070")
    plan.script.append("wait_idle")
    plan.started(victim, model.CAUSE_ABORT)
    plan.status(victim, model.CAUSE_ABORT, aborted=1)
    plan.script.append("wait 100")
    plan.script.append("r 010 00000077 00000022")
    plan.script.append("reset_engine")


# Killed job, narrower and wider followers: width, height, groups
MID_ROW_KILLED = (128, 16, 3)
MID_ROW_NARROW = 64
MID_ROW_WIDE = 256
MID_ROW_HEIGHT = 6
# Cycles from the start of the killed job to the abort, spread over its
# middle rows and over the three cycles of a pixel
MID_ROW_ABORT_WAITS = (1700, 2301, 2702, 3103, 3505, 4009)
# Cycles added to half of the reference length for the watchdog limit
MID_ROW_WATCHDOG_DELTAS = (0, 1, 2, 97, 193, 290)


def mid_row_followers(plan, tag, index):
    """A narrower and then a wider job behind a killed one. Their ranges
    step through one to three groups, so that each job uses other banks
    than the one before."""
    narrow = plan.job(tag, MID_ROW_NARROW, MID_ROW_HEIGHT, groups=1 + index % 3,
                      dmin=int(plan.rng.integers(0, 8)))
    wide = plan.job(tag + 1, MID_ROW_WIDE, MID_ROW_HEIGHT, groups=1 + (index + 2) % 3,
                    dmin=int(plan.rng.integers(0, 8)))
    return narrow, wide


def case_mid_row(plan, event):
    """Jobs ended by an abort or a watchdog expiry in the middle of a row,
    each followed by a narrower and a wider job that must be bit-exact.
    Memory answers at once, so the drain is short and the datapath is cleared
    while groups are still in flight."""
    if event not in ("abort", "watchdog"):
        raise SystemExit(f"unknown mid_row event {event}")
    width, height, groups = MID_ROW_KILLED
    base = plan.job(0x10, width, height, groups=groups)
    offsets = MID_ROW_ABORT_WAITS if event == "abort" else MID_ROW_WATCHDOG_DELTAS
    for index, offset in enumerate(offsets):
        tag = 0x10 + 4 * index
        if event == "abort":
            killed = base if index == 0 else plan.clone(base, tag)
            narrow, wide = mid_row_followers(plan, tag + 1, index)
            for desc in (killed, narrow, wide):
                plan.push(desc)
            plan.script.append(f"wait_job {tag:02x} started")
            plan.script.append(f"wait {offset:x}")
            plan.script.append(f"w 01c {tag:08x}")
            plan.started(killed, model.CAUSE_ABORT)
            plan.status(killed, model.CAUSE_ABORT, aborted=1)
        else:
            # A clean copy gives the length, and its status stays at the head
            # of the queue while the limit is taken from its S_CYCLES
            reference = base if index == 0 else plan.clone(base, tag)
            killed = plan.clone(base, tag + 1)
            narrow, wide = mid_row_followers(plan, tag + 2, index)
            plan.push(reference)
            plan.started(reference, model.CAUSE_OK, "ok")
            plan.script.append(f"status {status_word(reference.tag, model.CAUSE_OK):08x} 00000000")
            plan.script.append(f"crc {reference.tag}")
            for address, value in sorted(model.desc_registers(killed).items()):
                if address != 0x094:
                    plan.script.append(f"w {address:03x} {value:08x}")
            plan.script.append(f"w_cycles 094 1 2 {offset}")
            plan.script.append("w 0a0 00000001")
            plan.push(narrow)
            plan.push(wide)
            plan.script.append("w 118 00000001")
            plan.started(killed, model.CAUSE_WATCHDOG)
            plan.status(killed, model.CAUSE_WATCHDOG)
        for desc in (narrow, wide):
            plan.started(desc, model.CAUSE_OK)
            plan.status(desc, model.CAUSE_OK, check_crc=True)


def case_phase_bus(plan, queued=False):
    """SLVERR and DECERR while reads and writes overlap, and in the frame's
    last write burst. The jobs are taller than the line cache, so source rows
    are still read while the first map rows are written. With queued set,
    each job is pushed before the status of the one ahead of it is awaited,
    so every event has a job queued behind it."""
    events = [("left", RESP_SLVERR, 90), ("right", RESP_DECERR, 90),
              ("map", RESP_SLVERR, 8), ("map", RESP_DECERR, 8),
              ("hist_last", RESP_SLVERR, None), ("hist_last", RESP_DECERR, None)]
    victims = []
    for index, (where, resp, row) in enumerate(events):
        desc = plan.job(0xA0 + index, 128, 96, groups=1, dmin=index)
        if where in STREAMS:
            address = plan.read_error(desc, where, resp, row)
        else:
            address = plan.write_error(desc, where, resp, row)
        victims.append((desc, CAUSE_OF_RESP[resp], address))
    clean = plan.job(0xAF, 96, 12, groups=2)
    order = [desc for desc, _, _ in victims] + [clean]

    # Every error comes thousands of cycles into its frame, long after the
    # script has read and cleared the log entry of the job before it
    if queued:
        plan.push(order[0])
    for index, (desc, cause, address) in enumerate(victims):
        plan.push(order[index + 1] if queued else desc)
        plan.started(desc, cause)
        plan.status(desc, cause, address)
    if not queued:
        plan.push(clean)
    plan.started(clean, model.CAUSE_OK)
    plan.status(clean, model.CAUSE_OK, check_crc=True)


def case_phase_watchdog(plan):
    """A tall reference job gives the length, then watchdog limits that expire
    before the first write, while reads and writes overlap, and in the last
    write burst. The test list sets a read latency close to the time between
    two source rows, so a read is nearly always outstanding in the middle of
    the job, and a write latency well above the 40 cycles kept before the
    end, which the last write burst lasts at least."""
    reference = plan.job(0xB0, 128, 96, groups=1)
    clones = [
        (plan.clone(reference, 0xB1), 1, 64, 0),
        (plan.clone(reference, 0xB2), 1, 4, 0),
        (plan.clone(reference, 0xB3), 1, 5, 0),
        (plan.clone(reference, 0xB4), 1, 6, 0),
        (plan.clone(reference, 0xB5), 1, 1, -40),
    ]
    plan.push(reference)
    plan.started(reference, model.CAUSE_OK, "ok")
    plan.script.append(f"status {status_word(reference.tag, model.CAUSE_OK):08x} 00000000")
    plan.script.append(f"crc {reference.tag}")
    for desc, numerator, denominator, delta in clones:
        for address, value in sorted(model.desc_registers(desc).items()):
            if address != 0x094:
                plan.script.append(f"w {address:03x} {value:08x}")
        plan.script.append(f"w_cycles 094 {numerator} {denominator} {delta}")
        plan.script.append("w 0a0 00000001")
    plan.script.append("w 118 00000001")
    for desc, _, _, _ in clones:
        plan.started(desc, model.CAUSE_WATCHDOG)
        plan.status(desc, model.CAUSE_WATCHDOG, log=False)


def case_phase_abort(plan):
    """An abort while a map burst and a source row read are both outstanding,
    in a job taller than the line cache."""
    victim = plan.job(0xC0, 128, 96, groups=1)
    after = plan.job(0xC1, 96, 12, groups=2)
    plan.push(victim)
    plan.push(after)
    plan.script.append("wait_job c0 traffic")
    plan.script.append("w 01c 000000c0")
    plan.started(victim, model.CAUSE_ABORT)
    plan.status(victim, model.CAUSE_ABORT, aborted=1)
    plan.started(after, model.CAUSE_OK)
    plan.status(after, model.CAUSE_OK, check_crc=True)


def case_ecc(plan, target, skip=None):
    """One flipped bit is corrected and counted, two flipped bits mark the
    job corrupt, and a clean job counts nothing."""
    # Writes to the RAM instance before the one that takes the flip, about
    # four rows into the job
    skips = {"rect": 12, "cost": 2, "pbuf": 3 * 128, "rowmin": 3 * 128, "post": 128 // 4,
             "post_hi": 128 // 4}
    skips.update(MESH_SKIPS)
    # Counted pixels, one histogram write each
    skips["hist"] = 4 * 128
    skips["rect_r"] = skips["rect"]
    if skip is not None:
        skips[target] = skip
    single = plan.job(0x80, 128, 16, groups=2)
    double = plan.job(0x81, 128, 16, groups=1)
    clean = plan.job(0x82, 96, 12, groups=1)
    plan.flip(single, target, 1, skips[target])
    plan.flip(double, target, 2, skips[target])
    plan.script.append("ecc_check")
    plan.push(single)
    plan.started(single, model.CAUSE_OK)
    plan.status(single, model.CAUSE_OK, check_crc=True)
    plan.script.append("ecc_check")
    plan.push(double)
    plan.started(double, model.CAUSE_OK, "corrupt")
    plan.status(double, model.CAUSE_OK, corrupt=1)
    plan.script.append("ecc_check")
    plan.push(clean)
    plan.started(clean, model.CAUSE_OK)
    plan.status(clean, model.CAUSE_OK, check_crc=True)
    plan.script.append("ecc_check")


# Eight-path cases
def case_eight_bus(plan):
    """SLVERR and DECERR in the reverse pass (an image read and a record
    write), at the switch (the record burst of row 0 that holds column 0,
    the last one the reverse scan completes) and in the forward pass (a
    record read and a map write), each job queued behind the one before. A
    refused eight-path descriptor sits between them."""
    width, height = 128, 12
    victims = []
    events = [("left", RESP_SLVERR), ("record_write", RESP_DECERR), ("switch", RESP_SLVERR),
              ("record_read", RESP_DECERR), ("map", RESP_SLVERR), ("record_read", RESP_SLVERR)]
    for index, (where, resp) in enumerate(events):
        desc = plan.job(0x90 + index, width, height, groups=1 + index % 3, dmin=index, eight_path=1,
                        lmesh="shift")
        if where == "left":
            # The reverse pass reads the bottom row first
            address = plan.read_error(desc, "left", resp, row=height - 1)
        elif where == "record_write":
            address = plan.record_error(desc, resp, 48, height // 2, write=True)
        elif where == "switch":
            address = plan.record_error(desc, resp, 0, 0, write=True)
        elif where == "record_read":
            address = plan.record_error(desc, resp, 37 + 16 * index, height // 2 + index % 2,
                                        write=False)
        else:
            address = plan.write_error(desc, "map", resp)
        victims.append((desc, CAUSE_OF_RESP[resp], address))
    refused = plan.job(0x9E, 64, 4, groups=1, eight_path=1)
    refused.scratch_base += 16
    clean = plan.job(0x9F, 96, 8, groups=2, eight_path=1)
    order = [desc for desc, _, _ in victims]
    order.insert(3, refused)
    plan.push(order[0])
    for index, desc in enumerate(order):
        plan.push(order[index + 1] if index + 1 < len(order) else clean)
        if desc is refused:
            # The refusal is pushed right after the job before it, before the
            # script clears that job's interrupt and error log, so neither
            # shows it any more
            plan.checks.append(("status", desc.tag, model.CAUSE_BAD_DESC))
            plan.status(desc, model.CAUSE_BAD_DESC, log=False)
            continue
        cause, address = next((cause, address) for victim, cause, address in victims if victim is desc)
        plan.started(desc, cause)
        plan.status(desc, cause, address)
    plan.started(clean, model.CAUSE_OK, "ok")
    plan.status(clean, model.CAUSE_OK, check_crc=True)


def case_eight_watchdog(plan):
    """A reference eight-path job, then the same job with watchdog limits in
    its reverse pass, at the cycle its reverse pass ended and in its forward
    pass, and one limit above its length. The same two-pass job does not
    take exactly the same time again (with 850 cycles of latency it took 95
    cycles more than the reference), so that limit is an eighth above the
    reference length."""
    reference = plan.job(0x70, 128, 24, groups=2, eight_path=1, lmesh="shift")
    clones = [
        (plan.clone(reference, 0x71), "w_cycles 094 1 4 0", model.CAUSE_WATCHDOG),
        (plan.clone(reference, 0x72), f"w_switch 094 {reference.tag:x} 0", model.CAUSE_WATCHDOG),
        (plan.clone(reference, 0x73), "w_cycles 094 3 4 0", model.CAUSE_WATCHDOG),
        (plan.clone(reference, 0x74), "w_cycles 094 9 8 0", model.CAUSE_OK),
    ]
    plan.push(reference)
    plan.started(reference, model.CAUSE_OK, "ok")
    word = status_word(reference.tag, model.CAUSE_OK, eight=1)
    plan.script.append(f"status {word:08x} 00000000")
    plan.script.append(f"crc {reference.tag}")
    for desc, limit, _ in clones:
        for address, value in sorted(model.desc_registers(desc).items()):
            if address != 0x094:
                plan.script.append(f"w {address:03x} {value:08x}")
        plan.script.append(limit)
        plan.script.append("w 0a0 00000001")
    plan.script.append("w 118 00000001")
    for desc, _, cause in clones:
        plan.started(desc, cause, "ok" if cause == model.CAUSE_OK else None)
        plan.status(desc, cause, check_crc=cause == model.CAUSE_OK, log=False)
    log_word = 1 << 31 | clones[0][0].tag << 8 | model.CAUSE_WATCHDOG
    plan.script.append(f"r 020 ffffffff {log_word:08x}")
    plan.script.append(f"r 014 {IRQ_ERROR:08x} {IRQ_ERROR:08x}")


def case_eight_abort(plan):
    """Aborts in the reverse pass, at the switch with the last record
    responses held, during the last record burst and in the forward pass,
    and an abort with another tag that the job ignores."""
    victims = [
        (plan.job(0x60, 128, 16, groups=2, eight_path=1), "wait_job 60 reverse\nw 01c 00000060"),
        (plan.job(0x61, 96, 12, groups=1, eight_path=1, dmin=3), "abort_switch 61"),
        (plan.job(0x62, 128, 8, groups=3, eight_path=1), "abort_rec_burst 62"),
        (plan.job(0x63, 128, 16, groups=1, eight_path=1, lmesh="shift"),
         "wait_job 63 forward\nw 01c 00000063"),
    ]
    wrong = plan.job(0x64, 64, 8, groups=2, eight_path=1)
    plan.push(victims[0][0])
    for index, (desc, action) in enumerate(victims):
        plan.push(victims[index + 1][0] if index + 1 < len(victims) else wrong)
        plan.script += action.split("\n")
        plan.started(desc, model.CAUSE_ABORT)
        plan.status(desc, model.CAUSE_ABORT, aborted=1)
    plan.script.append("wait_job 64 reverse")
    plan.script.append("w 01c 00000077")
    plan.script.append("w 01c 00000063")
    plan.started(wrong, model.CAUSE_OK, "ok")
    plan.status(wrong, model.CAUSE_OK, check_crc=True)


def case_eight_switch(plan):
    """Watchdog expiries and aborts aimed at the switch between the passes.
    A reference job gives the length of its reverse pass, and copies of it
    take watchdog limits from eight cycles before that end to two after it.
    Further copies are aborted after a wait from their start of 16 cycles
    to one cycle less than the reverse pass of the reference. Every copy runs alone and
    must end with its event in whichever pass it lands. The coverage build
    counts the copies that meet the switch."""
    reference = plan.job(0x40, 32, 4, groups=1, eight_path=1)
    plan.push(reference)
    plan.started(reference, model.CAUSE_OK, "ok")
    plan.status(reference, model.CAUSE_OK, check_crc=True)
    tag = reference.tag + 1
    for delta in SWITCH_WATCHDOG_DELTAS:
        desc = plan.clone(reference, tag)
        for address, value in sorted(model.desc_registers(desc).items()):
            if address != 0x094:
                plan.script.append(f"w {address:03x} {value:08x}")
        plan.script.append(f"w_switch 094 {reference.tag:x} {delta}")
        plan.script.append("w 0a0 00000001")
        plan.started(desc, model.CAUSE_WATCHDOG)
        plan.status(desc, model.CAUSE_WATCHDOG)
        tag += 1
    for delta in SWITCH_ABORT_DELTAS:
        desc = plan.clone(reference, tag)
        plan.push(desc)
        plan.script += ["wait_start", f"wait_switch {reference.tag:x} {delta}", f"w 01c {tag:08x}"]
        plan.started(desc, model.CAUSE_ABORT)
        plan.status(desc, model.CAUSE_ABORT, aborted=1)
        tag += 1


def case_eight_switch_read(plan):
    """SLVERR and DECERR at the switch. Both meshes map output row y to
    source row 61 + 2y, so no pixel needs source rows 0 to 60. The reverse
    pass reads them last, as the line cache window reaches them, and with a
    long read latency their data comes back after the last record response.
    A failing beat in source row 0 is then seen while the sequencer waits at
    the switch for the reads."""
    width, height = 16, 80
    mesh = model.zoom_mesh(width, height, 2.0, centre_row=-61.0)
    for index, resp in enumerate((RESP_SLVERR, RESP_DECERR)):
        desc = plan.job(0x50 + index, width, height, groups=1, dmin=index, eight_path=1)
        plan.memory.place_mesh(desc.lmesh_base, desc.lmesh_stride, mesh)
        plan.memory.place_mesh(desc.rmesh_base, desc.rmesh_stride, mesh)
        address = plan.read_error(desc, "left", resp, row=0)
        plan.push(desc)
        plan.started(desc, CAUSE_OF_RESP[resp])
        plan.status(desc, CAUSE_OF_RESP[resp], address)


def case_eight_ecc(plan, lane):
    """One flipped bit in a record buffer word is corrected and counted under
    source 9, two flipped bits mark the job corrupt."""
    target = "rec_a" if lane == "a" else "rec_b"
    single = plan.job(0x84, 128, 12, groups=2, eight_path=1)
    double = plan.job(0x85, 96, 10, groups=1, eight_path=1)
    clean = plan.job(0x86, 64, 6, groups=1, eight_path=1)
    # Records moved into the buffer of the lane before the one that takes the flip
    plan.flip(single, target, 1, 3 * 128 // 2 + 5)
    plan.flip(double, target, 2, 96 // 2 + 9)
    plan.script.append("ecc_check")
    plan.push(single)
    plan.started(single, model.CAUSE_OK, "ok")
    plan.status(single, model.CAUSE_OK, check_crc=True)
    plan.script.append("ecc_check")
    plan.push(double)
    plan.started(double, model.CAUSE_OK, "corrupt")
    plan.status(double, model.CAUSE_OK, corrupt=1)
    plan.script.append("ecc_check")
    plan.push(clean)
    plan.started(clean, model.CAUSE_OK, "ok")
    plan.status(clean, model.CAUSE_OK, check_crc=True)
    plan.script.append("ecc_check")


# 384-level cases
def case_coarse_bus(plan):
    """SLVERR and DECERR in the coarse pass (an image read and a guide
    write), at the switch (the last guide burst, whose response is the last
    one the coarse pass waits for) and in the fine pass (a guide read by
    either lane and a map write), each job queued behind the one before. A
    refused 384-level descriptor sits between them."""
    width, height = 128, 12
    events = [("left", RESP_SLVERR), ("guide_write", RESP_DECERR), ("switch", RESP_SLVERR),
              ("guide_read", RESP_DECERR), ("map", RESP_SLVERR), ("guide_read", RESP_SLVERR)]
    victims = []
    for index, (where, resp) in enumerate(events):
        desc = plan.job(0x30 + index, width, height, groups=3, dmin=2 * index, coarse_fine=1,
                        lmesh="shift")
        if where == "left":
            address = plan.read_error(desc, "left", resp)
        elif where == "guide_write":
            address = plan.guide_error(desc, resp, height // 4, write=True)
        elif where == "switch":
            address = plan.guide_error(desc, resp, height // 2 - 1, write=True, last=True)
        elif where == "guide_read":
            address = plan.guide_error(desc, resp, 1 + index % 3, write=False)
        else:
            address = plan.write_error(desc, "map", resp)
        victims.append((desc, CAUSE_OF_RESP[resp], address))
    refused = plan.job(0x3E, 64, 4, groups=3, coarse_fine=1)
    refused.height = 5
    clean = plan.job(0x3F, 96, 8, groups=3, coarse_fine=1)
    order = [desc for desc, _, _ in victims]
    order.insert(3, refused)
    plan.push(order[0])
    for index, desc in enumerate(order):
        plan.push(order[index + 1] if index + 1 < len(order) else clean)
        if desc is refused:
            plan.checks.append(("status", desc.tag, model.CAUSE_BAD_DESC))
            plan.status(desc, model.CAUSE_BAD_DESC, log=False)
            continue
        cause, address = next((cause, address) for victim, cause, address in victims if victim is desc)
        plan.started(desc, cause)
        plan.status(desc, cause, address)
    plan.started(clean, model.CAUSE_OK, "ok")
    plan.status(clean, model.CAUSE_OK, check_crc=True)


def case_coarse_watchdog(plan):
    """A reference 384-level job, then the same job with watchdog limits in
    its coarse pass (a tenth of the reference), at the cycle its fine pass
    started and in its fine pass (three quarters), and one limit an eighth
    above its length."""
    reference = plan.job(0x70, 128, 16, groups=3, coarse_fine=1, lmesh="shift")
    clones = [
        (plan.clone(reference, 0x71), "w_cycles 094 1 10 0", model.CAUSE_WATCHDOG),
        (plan.clone(reference, 0x72), f"w_switch 094 {reference.tag:x} 0", model.CAUSE_WATCHDOG),
        (plan.clone(reference, 0x73), "w_cycles 094 3 4 0", model.CAUSE_WATCHDOG),
        (plan.clone(reference, 0x74), "w_cycles 094 9 8 0", model.CAUSE_OK),
    ]
    plan.push(reference)
    plan.started(reference, model.CAUSE_OK, "ok")
    word = status_word(reference.tag, model.CAUSE_OK, coarse=1)
    plan.script.append(f"status {word:08x} 00000000")
    plan.script.append(f"crc {reference.tag}")
    for desc, limit, _ in clones:
        for address, value in sorted(model.desc_registers(desc).items()):
            if address != 0x094:
                plan.script.append(f"w {address:03x} {value:08x}")
        plan.script.append(limit)
        plan.script.append("w 0a0 00000001")
    plan.script.append("w 118 00000001")
    for desc, _, cause in clones:
        plan.started(desc, cause, "ok" if cause == model.CAUSE_OK else None)
        plan.status(desc, cause, check_crc=cause == model.CAUSE_OK, log=False)
    log_word = 1 << 31 | clones[0][0].tag << 8 | model.CAUSE_WATCHDOG
    plan.script.append(f"r 020 ffffffff {log_word:08x}")
    plan.script.append(f"r 014 {IRQ_ERROR:08x} {IRQ_ERROR:08x}")


def case_coarse_abort(plan):
    """Aborts in the coarse pass, at the switch with the last guide
    responses held and in the fine pass, and an abort with another tag that
    the job ignores."""
    victims = [
        (plan.job(0x60, 128, 16, groups=3, coarse_fine=1), "wait_job 60 coarse\nw 01c 00000060"),
        (plan.job(0x61, 96, 12, groups=3, coarse_fine=1, dmin=4), "abort_switch 61"),
        (plan.job(0x62, 128, 16, groups=3, coarse_fine=1, lmesh="shift"),
         "wait_job 62 fine\nw 01c 00000062"),
    ]
    wrong = plan.job(0x64, 64, 8, groups=3, coarse_fine=1)
    plan.push(victims[0][0])
    for index, (desc, action) in enumerate(victims):
        plan.push(victims[index + 1][0] if index + 1 < len(victims) else wrong)
        plan.script += action.split("\n")
        plan.started(desc, model.CAUSE_ABORT)
        plan.status(desc, model.CAUSE_ABORT, aborted=1)
    plan.script.append("wait_job 64 coarse")
    plan.script.append("w 01c 00000077")
    plan.script.append("w 01c 00000062")
    plan.started(wrong, model.CAUSE_OK, "ok")
    plan.status(wrong, model.CAUSE_OK, check_crc=True)


def case_coarse_switch(plan):
    """Watchdog expiries and aborts aimed at the switch between the passes,
    timed from the start of the reference job's fine pass as in the
    eight-path switch case. Every copy runs alone and must end with its
    event in whichever pass it lands."""
    reference = plan.job(0x40, 32, 4, groups=3, coarse_fine=1)
    plan.push(reference)
    plan.started(reference, model.CAUSE_OK, "ok")
    plan.status(reference, model.CAUSE_OK, check_crc=True)
    tag = reference.tag + 1
    for delta in SWITCH_WATCHDOG_DELTAS:
        desc = plan.clone(reference, tag)
        for address, value in sorted(model.desc_registers(desc).items()):
            if address != 0x094:
                plan.script.append(f"w {address:03x} {value:08x}")
        plan.script.append(f"w_switch 094 {reference.tag:x} {delta}")
        plan.script.append("w 0a0 00000001")
        plan.started(desc, model.CAUSE_WATCHDOG)
        plan.status(desc, model.CAUSE_WATCHDOG)
        tag += 1
    for delta in SWITCH_ABORT_DELTAS:
        desc = plan.clone(reference, tag)
        plan.push(desc)
        plan.script += ["wait_start", f"wait_switch {reference.tag:x} {delta}", f"w 01c {tag:08x}"]
        plan.started(desc, model.CAUSE_ABORT)
        plan.status(desc, model.CAUSE_ABORT, aborted=1)
        tag += 1


def case_coarse_switch_read(plan):
    """SLVERR and DECERR at the switch. Both meshes map output row y to
    source row y / 4, so the pixels need only source rows 0 to 32. cnk_rect
    still allows 64 rows past its window base, and the base takes its last
    step near the end of the coarse pass, so the reads of the rows above
    are among the last of the pass. With 850 cycles of read latency and 10
    of write latency their data comes back after the last guide response,
    while the sequencer waits at the switch. The failing rows, 48 in the
    first job and 60 in the second, were picked by trying rows on the
    engine, and the cover points of the switch show whether the event still
    lands there."""
    width, height = 32, 128
    mesh = model.zoom_mesh(width, height, 0.25, centre_row=0.0)
    for index, (resp, row) in enumerate(((RESP_SLVERR, 48), (RESP_DECERR, 60))):
        desc = plan.job(0x58 + index, width, height, groups=3, dmin=2, coarse_fine=1)
        plan.memory.place_mesh(desc.lmesh_base, desc.lmesh_stride, mesh)
        plan.memory.place_mesh(desc.rmesh_base, desc.rmesh_stride, mesh)
        address = plan.read_error(desc, "left", resp, row=row)
        plan.push(desc)
        plan.started(desc, CAUSE_OF_RESP[resp])
        plan.status(desc, CAUSE_OF_RESP[resp], address)


def break_coarse(desc, rule):
    """desc with one rule of 384-level mode set, the regions left in place."""
    if rule.startswith("dmin "):
        desc.dmin = int(rule.split()[1])
    elif rule == "groups 2":
        desc.groups = 2
    elif rule == "eight_path":
        desc.eight_path = 1
    elif rule == "width 48":
        desc.width = 48
    elif rule == "height 5":
        desc.height = 5
    elif rule == "stride below W":
        desc.scratch_stride = desc.width - model.BEAT_BYTES
    elif rule == "wrap":
        # Two guide rows, so the second one passes the top of the address space
        desc.height = 4
        desc.scratch_base = (1 << 32) - model.SCRATCH_ALIGN
    elif rule.startswith("overlap "):
        # The guide region starts on the last aligned address inside the other region
        name = rule.split()[1]
        if name == "hist":
            low, high = desc.hist_base, desc.hist_base + model.HIST_BYTES
        else:
            rows = model.mesh_dims(desc)[0] if name in ("lmesh", "rmesh") else desc.height
            row_bytes = {"left": desc.width, "right": desc.width, "map": 2 * desc.width}.get(
                name, model.mesh_row_bytes(desc))
            low, high = top.region_span(getattr(desc, name + "_base"), getattr(desc, name + "_stride"),
                                        rows, row_bytes)
        desc.scratch_base = (high - 1) // model.SCRATCH_ALIGN * model.SCRATCH_ALIGN
        if desc.scratch_base + desc.width <= low:
            raise SystemExit(f"no aligned guide base overlaps {name}")
    else:
        raise SystemExit(f"unknown rule {rule}")
    return desc


# Rules of the 384-level descriptor check: DMIN even and at most 128 in
# place of DMIN + 192 at most 256, GROUPS 3, no EIGHT_PATH, W a multiple of
# 32, H even, the scratch stride at least W, and a guide region that
# neither wraps nor overlaps another region. DMIN 126 and 128 pass.
COARSE_RULES = ("dmin 126", "dmin 127", "dmin 128", "dmin 130", "groups 2", "eight_path",
                "width 48", "height 5", "stride below W", "wrap", "overlap left", "overlap right",
                "overlap lmesh", "overlap rmesh", "overlap map", "overlap hist")
COARSE_ACCEPTED = ("dmin 126", "dmin 128")


def case_coarse_bad_desc(plan):
    """One 384-level descriptor for each rule of the mode, each queued
    behind the one before. The two that pass run bit-exact, the others end
    with BAD_DESC, and every one gets exactly one status."""
    descs = []
    for number, rule in enumerate(COARSE_RULES):
        desc = plan.job(0x50 + number, 192, 2, groups=3, coarse_fine=1)
        break_coarse(desc, rule)
        passes = model.check_descriptor(desc, top.coarse_features())
        if passes != (rule in COARSE_ACCEPTED):
            raise SystemExit(f"{rule}: the model's descriptor check {'passes' if passes else 'refuses'} it")
        descs.append((desc, rule))
    plan.push(descs[0][0])
    for index, (desc, rule) in enumerate(descs):
        if index + 1 < len(descs):
            plan.push(descs[index + 1][0])
        if rule in COARSE_ACCEPTED:
            plan.started(desc, model.CAUSE_OK, "ok")
            plan.status(desc, model.CAUSE_OK, check_crc=True, log=False)
        else:
            plan.checks.append(("status", desc.tag, model.CAUSE_BAD_DESC))
            plan.status(desc, model.CAUSE_BAD_DESC, log=False)
        print(f"job {desc.tag:#x}: {rule}, {'accepted' if rule in COARSE_ACCEPTED else 'refused'}")


def break_descriptor(desc, rng):
    """One rule of the descriptor check broken, the regions left in place."""
    rule = int(rng.integers(0, 4))
    if rule == 0:
        desc.dmin = model.DISP_LIMIT - desc.levels + 1 + int(rng.integers(0, desc.levels - 1))
    elif rule == 1:
        desc.map_stride = 2 * desc.width - model.BEAT_BYTES
    elif rule == 2:
        desc.left_base += 8
    else:
        desc.watchdog = 0
    if model.check_descriptor(desc):
        raise SystemExit(f"job {desc.tag}: the broken descriptor passes the model's check")


def case_campaign(plan, jobs):
    """Random jobs with one random event each, two in flight at a time."""
    rng = np.random.default_rng(plan.seed + 1000)
    kinds = ["none", "read", "write", "watchdog", "abort_reads", "abort_writes", "abort_wrong",
             "ecc1", "ecc2"]
    if plan.features != "none":
        kinds.append("bad_desc")
    planned = []
    for index in range(jobs):
        tag = 0x90 + index
        kind = kinds[int(rng.integers(0, len(kinds)))]
        width = 128 if kind == "write" else int(rng.choice([64, 96, 128]))
        height = int(rng.integers(8, 17))
        groups = int(rng.integers(1, 3 if plan.features == "none" else 4))
        desc = plan.job(tag, width, height, groups=groups, dmin=int(rng.integers(0, 8)))
        event = {"kind": kind, "cause": model.CAUSE_OK, "addr": 0, "aborted": 0, "corrupt": 0}
        if kind == "read":
            resp = int(rng.choice([RESP_SLVERR, RESP_DECERR]))
            stream = STREAMS[int(rng.integers(0, 4))]
            event["addr"] = plan.read_error(desc, stream, resp)
            event["cause"] = CAUSE_OF_RESP[resp]
        elif kind == "write":
            resp = int(rng.choice([RESP_SLVERR, RESP_DECERR]))
            region = WRITES[int(rng.integers(0, 2))]
            event["addr"] = plan.write_error(desc, region, resp)
            event["cause"] = CAUSE_OF_RESP[resp]
        elif kind == "watchdog":
            # Shorter than any job of this size can take at 3 cycles a pixel
            desc.watchdog = int(rng.integers(600, 2000))
            event["cause"] = model.CAUSE_WATCHDOG
        elif kind in ("abort_reads", "abort_writes"):
            event["cause"] = model.CAUSE_ABORT
            event["aborted"] = 1
        elif kind in ("ecc1", "ecc2"):
            target = list(FLIP_TARGETS)[int(rng.integers(0, len(FLIP_TARGETS)))]
            skip = {"rect": width // 16, "cost": 1, "pbuf": 2 * width, "rowmin": 2 * width,
                    "post": width // 4}[target]
            plan.flip(desc, target, 1 if kind == "ecc1" else 2, skip)
            event["corrupt"] = 1 if kind == "ecc2" else 0
            event["target"] = target
        elif kind == "bad_desc":
            break_descriptor(desc, rng)
            event["cause"] = model.CAUSE_BAD_DESC
        planned.append((desc, event))
        print(f"job {tag:#x}: {width}x{height}, {groups} groups, event {kind}"
              + (f" at {event['addr']:#x}" if event["addr"] else "")
              + (f" in {event['target']}" if "target" in event else "")
              + (f", features {', '.join(top.enabled_features(desc)) or 'none'}"
                 if plan.features != "none" else ""))

    # Two jobs in flight. A bad descriptor gets its status as soon as it is
    # taken, so it is pushed only once every job before it has been handled,
    # and nothing goes behind it until it is handled too. Otherwise its
    # interrupt and error log entry would mix with its neighbours'.
    queue = {"next": 0, "open": 0}

    def fill():
        while queue["next"] < len(planned) and queue["open"] < 2:
            bad = planned[queue["next"]][1]["kind"] == "bad_desc"
            if bad and queue["open"] > 0:
                break
            plan.push(planned[queue["next"]][0])
            queue["next"] += 1
            queue["open"] += 1
            if bad:
                break

    fill()
    for index, (desc, event) in enumerate(planned):
        kind = event["kind"]
        if kind == "abort_reads":
            plan.script.append(f"wait_job {desc.tag:02x} reads")
            plan.script.append(f"w 01c {desc.tag:08x}")
        elif kind == "abort_writes":
            plan.script.append(f"wait_job {desc.tag:02x} writes")
            plan.script.append(f"w 01c {desc.tag:08x}")
        elif kind == "abort_wrong":
            plan.script.append(f"wait_job {desc.tag:02x} writes")
            plan.script.append(f"w 01c {desc.tag ^ 0x40:08x}")
        clean = event["cause"] == model.CAUSE_OK and not event["corrupt"]
        if kind == "bad_desc":
            plan.checks.append(("status", desc.tag, event["cause"]))
        else:
            plan.started(desc, event["cause"], None if clean else "event")
        plan.status(desc, event["cause"], event["addr"], corrupt=event["corrupt"],
                    aborted=event["aborted"], check_crc=clean)
        queue["open"] -= 1
        fill()
    plan.script.append("ecc_check")


def case_bad_desc_queue(plan):
    """Two descriptors that fail the check, queued behind a running job and
    followed by a clean one, so each refusal has a queued job behind it."""
    running = plan.job(0xD0, 64, 8, groups=1)
    refused = [plan.job(0xD1, 96, 12, groups=2), plan.job(0xD2, 64, 8, groups=1)]
    clean = plan.job(0xD3, 96, 12, groups=2)
    for desc in refused:
        break_descriptor(desc, plan.rng)
    for desc in [running] + refused + [clean]:
        plan.push(desc)

    # The refusals follow the running job's status at once, so the interrupt
    # and the error log are checked only after the last status
    plan.started(running, model.CAUSE_OK)
    plan.status(running, model.CAUSE_OK, check_crc=True, log=False)
    for desc in refused:
        plan.checks.append(("status", desc.tag, model.CAUSE_BAD_DESC))
        plan.status(desc, model.CAUSE_BAD_DESC, log=False)
    plan.started(clean, model.CAUSE_OK)
    plan.status(clean, model.CAUSE_OK, check_crc=True, log=False)
    log_word = 1 << 31 | refused[0].tag << 8 | model.CAUSE_BAD_DESC
    plan.script.append(f"r 020 ffffffff {log_word:08x}")
    plan.script.append(f"r 014 {IRQ_ERROR:08x} {IRQ_ERROR:08x}")
    plan.script.append(f"w 014 {IRQ_DONE_ERROR:08x}")
    plan.script.append("w 028 00000001")


# Register rules and same-cycle rules of the specification at the top level
RW_REGISTERS = [0x00C, 0x018] + [address for address in range(0x040, 0x098, 4)]
STATUS_REGISTERS = range(0x100, 0x118, 4)
ECC_REGISTERS = range(0x200, 0x248, 4)


def case_spec_regs(plan):
    """Address bits 1:0, reads of write-only registers, a push and a pop with
    data 0, the status registers of an empty queue, o_irq for DONE, OVERFLOW
    and ERROR, and every register at its reset value after an engine reset.
    The testbench drives PPROT 7 on its own accesses in this test."""
    script = plan.script
    script += ["w 041 000000a5", "r 040 ffffffff 000000a5", "r 043 ffffffff 000000a5",
               "w 042 00000000", "r 040 ffffffff 00000000"]
    for address in (0x01C, 0x028, 0x280):
        script += [f"w {address:03x} 000000ff", f"r {address:03x} ffffffff 00000000"]

    # A job pushed and popped with data 0, with DONE the only enabled interrupt
    clean = plan.job(0xA0, 128, 16, groups=2)
    plan.flip(clean, "rect", 1, 12)
    script += ["w 014 0000001f", "w 018 00000001", "irq 0"]
    for address, value in sorted(model.desc_registers(clean).items()):
        script.append(f"w {address:03x} {value:08x}")
    script.append("w 0a0 00000000")
    plan.started(clean, model.CAUSE_OK, "ok")
    script.append(f"status {status_word(clean.tag, model.CAUSE_OK):08x} 00000000")
    script += [f"crc {clean.tag}", "rnz 114 ffffffff", "irq 1", "r 014 00000003 00000001",
               "rnz 200 0000ffff", "w 118 00000000"]
    script += [f"r {address:03x} ffffffff 00000000" for address in STATUS_REGISTERS]
    script += ["r 0a0 ffffffff 00000000", "r 118 ffffffff 00000000", "w 014 00000001", "irq 0",
               "r 020 80000000 00000000"]

    # The staging registers keep their values, so a second push that changes
    # only the tag and the output bases runs the same job
    again = plan.clone(clean, 0xA2)
    for address in (0x040, 0x088, 0x090):
        script.append(f"w {address:03x} {model.desc_registers(again)[address]:08x}")
    script.append("w 0a0 00000001")
    plan.started(again, model.CAUSE_OK, "ok")
    script.append(f"status {status_word(again.tag, model.CAUSE_OK):08x} 00000000")
    script += [f"crc {again.tag}", "w 118 00000001"]

    # A pop of the empty queue with only OVERFLOW enabled
    script += ["w 014 0000001f", "w 018 00000008", "irq 0", "we 118 00000001",
               "r 014 0000000f 00000008", "irq 1", "w 014 00000008", "irq 0"]

    # A refused descriptor with only ERROR enabled, left in the log
    refused = clean.copy(tag=0xA1, watchdog=0)
    plan.descs[refused.tag] = refused
    script += ["w 018 00000002", "irq 0"]
    for address, value in sorted(model.desc_registers(refused).items()):
        script.append(f"w {address:03x} {value:08x}")
    script.append("w 0a0 00000001")
    plan.checks.append(("status", refused.tag, model.CAUSE_BAD_DESC))
    script.append(f"status {status_word(refused.tag, model.CAUSE_BAD_DESC):08x} 00000000")
    script += ["w 118 00000001", "irq 1", "r 014 00000003 00000003",
               f"r 020 ffffffff {1 << 31 | refused.tag << 8 | model.CAUSE_BAD_DESC:08x}"]

    # Engine reset by the safe sequence, then every register at its reset value
    script += ["w 00c 00000001", "w 018 0000001f", "rnz 040 000000ff", "rnz 044 ffffffff",
               "poll 010 00000002 00000002", "reset_engine", "irq 0"]
    script += [f"r {address:03x} ffffffff 00000000" for address in RW_REGISTERS]
    script += ["r 014 ffffffff 00000000", "r 020 ffffffff 00000000", "r 024 ffffffff 00000000",
               "r 010 ffffffff 00000002"]
    script += [f"r {address:03x} ffffffff 00000000" for address in STATUS_REGISTERS]
    script += [f"r {address:03x} ffffffff 00000000" for address in ECC_REGISTERS]


# Events of a job's end that a D_PUSH write into the full queue is aimed at:
# the status push and the take behind it, three trials each
MEET_PUSH_AIMS = ("take", "push") * 3


def case_meet(plan):
    """Every same-cycle rule that meets a queue pop or a status push. The
    testbench places the accesses by sweeps, and a full queue waits behind a
    running job. A first job of that kind learns how its end follows its
    last write response, and each later one must meet its aimed cycle."""
    trials = ("learn",) + MEET_PUSH_AIMS
    for trial, aim in enumerate(trials):
        running = plan.job(0xB0 + trial, 64, 4 + trial, groups=1)
        plan.push(running)
        plan.started(running, model.CAUSE_OK, "ok")
        plan.script.append(f"meet_push_full {running.tag:02x} {5 * trial:02x} {aim}")
    plan.script.append(f"meet_push_hits {len(MEET_PUSH_AIMS)}")
    for rule, first_tag in (("pop_empty", 0x50), ("w1c", 0x60), ("err_clear", 0x70)):
        plan.script.append(f"meet {rule} {first_tag:02x}")


def case_overlap(plan):
    """Overlapping regions are not detected. The map is then unspecified, but
    each job ends with one OK status and the next job is bit-exact. The
    testbench tells map and histogram writes apart by address, so the
    histogram overlaps an image rather than the map."""
    over_image = plan.job(0x90, 96, 12, groups=1)
    over_image.map_base = over_image.left_base
    over_reads = plan.job(0x91, 64, 8, groups=1)
    over_reads.hist_base = over_reads.right_base
    for desc in (over_image, over_reads):
        plan.push(desc)
        plan.started(desc, model.CAUSE_OK)
        plan.status(desc, model.CAUSE_OK)


# Registers read back while nothing may have happened: IRQ_STATUS, S_WORD,
# STATUS with its queue counts and the log's VALID bit
def quiet_reads(status):
    return ["r 014 ffffffff 00000000", "r 100 ffffffff 00000000",
            f"r 010 00000777 {status:08x}", "r 020 80000000 00000000"]


STATUS_IDLE = 0x002
STATUS_ONE_RESULT = 0x100
STATUS_TWO_QUEUED = 0x020


def case_abort_idle(plan):
    """Aborts written while no job runs: with both queues empty, with the
    finished job's status waiting, and with the aborted tags queued behind
    CTRL.STOP. None of them pushes a status, sets an interrupt bit or the
    log, and every aborted tag then runs bit-exact without ABORTED. o_irq is
    held low every cycle while every interrupt is enabled."""
    first = plan.job(0xC1, 96, 12, groups=2)
    queued = [plan.job(0xC2, 64, 8, groups=1, dmin=3), plan.job(0xC3, 128, 10, groups=3)]
    script = plan.script
    script += ["w 018 0000001f", "w 014 0000001f", "irq 0", "irq_watch 0"]

    # Both queues empty, among them the tags of the jobs pushed next
    script += ["w 01c 000000c1", "w 01c 000000c2", "w 01c 00000000", "w 01c 000000ff", "wait 40"]
    script += quiet_reads(STATUS_IDLE)
    script.append("irq_watch off")
    plan.push(first)
    plan.started(first, model.CAUSE_OK, "ok")
    script.append(f"status {status_word(first.tag, model.CAUSE_OK):08x} 00000000")
    script.append(f"crc {first.tag}")

    # The finished job's status at the head of the queue, the engine idle
    script += ["w 014 0000001f", "irq 0", "irq_watch 0", "w 01c 000000c1", "wait 40",
               f"r 100 ffffffff {status_word(first.tag, model.CAUSE_OK):08x}",
               f"r 010 00000777 {STATUS_IDLE | STATUS_ONE_RESULT:08x}",
               "r 014 ffffffff 00000000", "r 020 80000000 00000000", f"crc {first.tag}",
               "w 118 00000001"]

    # Two jobs queued behind STOP, both aborted and then released
    script.append("w 00c 00000001")
    for desc in queued:
        plan.push(desc)
    script += ["w 01c 000000c2", "w 01c 000000c3", "w 01c 000000c1", "wait 40"]
    script += quiet_reads(STATUS_IDLE | STATUS_TWO_QUEUED)
    script += ["irq_watch off", "w 00c 00000000"]
    for desc in queued:
        plan.started(desc, model.CAUSE_OK, "ok")
        plan.status(desc, model.CAUSE_OK, check_crc=True)


# Offsets of the abort from the take of its job. The first trial only
# learns where the take falls, whatever its offset says.
ABORT_TAKE_OFFSETS = (2, -1, 0, 1, -2, 2, -1, 0, 1, 3)


def case_abort_take(plan):
    """An abort with the tag of the job queued behind a running one, written
    from two cycles before to three cycles after the cycle in which that job
    is taken. Up to and including the take the abort is ignored and the job
    is bit-exact, from the next cycle on the job is aborted. The job behind
    each trial is bit-exact too."""
    for index, offset in enumerate(ABORT_TAKE_OFFSETS):
        prev_tag = 0x10 + 2 * index
        tag = prev_tag + 1
        prev = plan.job(prev_tag, 64, 6, groups=1, dmin=int(plan.rng.integers(0, 8)))
        job = plan.job(tag, int(plan.rng.choice([64, 96])), int(plan.rng.integers(4, 9)),
                       groups=1 + index % 3, dmin=int(plan.rng.integers(0, 8)))
        plan.push(prev)
        plan.push(job)
        plan.started(prev, model.CAUSE_OK, "ok")
        plan.started(job, model.CAUSE_OK, "race")
        plan.races.append(tag)
        plan.script.append(f"abort_take {prev_tag:02x} {tag:02x} {offset}")
    plan.script.append("abort_take_hits")


def case_irq_fatal(plan):
    """Only FATAL enabled. DONE, ECC, ERROR and OVERFLOW each set their bit
    and leave o_irq low, which is checked every cycle. A drain time-out then
    raises it, it stays high through the NOT_STARTED status behind, and
    clearing FATAL alone drops it while the other bits stay set."""
    script = plan.script
    script += ["w 014 0000001f", "w 018 00000004", "irq 0", "irq_watch 0"]

    # DONE alone
    clean = plan.job(0xC8, 64, 8, groups=1)
    plan.push(clean)
    plan.started(clean, model.CAUSE_OK, "ok")
    script.append(f"status {status_word(clean.tag, model.CAUSE_OK):08x} 00000000")
    script += [f"crc {clean.tag}", "w 118 00000001", "r 014 0000001f 00000001", "wait 20",
               "w 014 0000001f"]

    # ECC alone, from a corrected error in the left line cache
    corrected = plan.job(0xC9, 128, 16, groups=2)
    plan.flip(corrected, "rect", 1, 12)
    plan.push(corrected)
    plan.started(corrected, model.CAUSE_OK, "ok")
    script.append(f"status {status_word(corrected.tag, model.CAUSE_OK):08x} 00000000")
    script += [f"crc {corrected.tag}", "w 118 00000001", "r 014 0000001f 00000011",
               "w 014 00000001", "r 014 0000001f 00000010", "wait 20", "ecc_check"]

    # ERROR alone, from a refused descriptor once its DONE is cleared
    refused = clean.copy(tag=0xCA, watchdog=0)
    plan.descs[refused.tag] = refused
    plan.push(refused)
    plan.checks.append(("status", refused.tag, model.CAUSE_BAD_DESC))
    script.append(f"status {status_word(refused.tag, model.CAUSE_BAD_DESC):08x} 00000000")
    script += ["w 118 00000001", "r 014 0000001f 00000003", "w 014 00000001",
               "r 014 0000001f 00000002", "wait 20", "w 028 00000001"]

    # OVERFLOW, from a pop of the empty status queue, with ERROR still set
    script += ["we 118 00000001", "r 014 0000001f 0000000a", "wait 20"]

    # A drain time-out halts the engine with a job queued behind
    victim = plan.job(0xCB, 96, 80, groups=1)
    queued = plan.job(0xCC, 64, 8)
    late = plan.job(0xCD, 64, 8)
    plan.push(victim)
    script.append("wait_job cb started")
    plan.push(queued)
    script += ["wait_job cb traffic", "hold_r", "irq_watch fatal", "w 01c 000000cb"]
    plan.started(victim, model.CAUSE_DRAIN_TIMEOUT)
    word = status_word(victim.tag, model.CAUSE_DRAIN_TIMEOUT, aborted=1)
    script += [f"status {word:08x} 00000000", f"r 010 {STATUS_BUSY_IDLE_HALTED:08x} {STATUS_HALTED:08x}",
               "r 014 0000001f 0000000f", "irq 1", "w 118 00000001"]
    plan.checks.append(("status", queued.tag, model.CAUSE_NOT_STARTED))
    script += [f"status {status_word(queued.tag, model.CAUSE_NOT_STARTED):08x} 00000000",
               "w 118 00000001", "wait 20"]

    # FATAL cleared alone: o_irq falls with DONE, ERROR and OVERFLOW still set,
    # and a descriptor removed while halted does not raise it again
    script += ["irq_watch off", "w 014 00000004", "irq 0", "r 014 0000001f 0000000b",
               "irq_watch 0"]
    plan.push(late)
    plan.checks.append(("status", late.tag, model.CAUSE_NOT_STARTED))
    script += [f"status {status_word(late.tag, model.CAUSE_NOT_STARTED):08x} 00000000",
               "w 118 00000001", "wait 40", "r 014 0000001f 0000000b", "irq_watch off",
               f"r 010 00000777 {STATUS_HALTED:08x}",
               f"r 020 ffffffff {1 << 31 | victim.tag << 8 | model.CAUSE_DRAIN_TIMEOUT:08x}",
               "reset_all"]


# Drain time-outs whose held burst is answered after the DRAIN_TIMEOUT status:
# the victim's size, range and mode, the response held (R of a read burst or B
# of a write burst, counted from the victim's start over the IDs of the mask)
# and the fraction of the reference length that D_WATCHDOG is set to
IRQ_HALTED = 0x7
STATUS_HALTED_IDLE = 0x6
DRAIN_LATE_CASES = {
    # The fifth read burst of any ID, early in the reverse pass
    "eight": dict(width=16, height=1, groups=3, dmin=59, mode="eight_path", hold="r", ids=0x3F,
                  nth=5, watchdog=(1, 4)),
    # The first right mesh row of the reverse pass
    "eight_mesh": dict(width=64, height=6, groups=2, dmin=78, mode="eight_path", hold="r",
                       ids=0x08, nth=1, watchdog=(1, 4)),
    # The sixth read burst of any ID, in the coarse pass
    "coarse": dict(width=64, height=4, groups=3, dmin=24, mode="coarse_fine", hold="r", ids=0x3F,
                   nth=6, watchdog=(1, 8)),
    # The response of the second record burst, so the reverse pass cannot end
    "eight_b": dict(width=64, height=6, groups=2, dmin=10, mode="eight_path", hold="b", ids=0x02,
                    nth=2, watchdog=(3, 4)),
    # The response of the first guide burst, so the coarse pass cannot end
    "coarse_b": dict(width=64, height=4, groups=3, dmin=24, mode="coarse_fine", hold="b",
                     ids=0x01, nth=1, watchdog=(3, 4)),
}


def case_drain_late(plan, variant):
    """A watchdog expiry while the memory holds one response of the job, so
    the drain times out and the engine halts. The held response then arrives,
    which AXI allows at any latency. In the halted state every ECC counter
    must stay zero because no RAM bit was flipped, IRQ_STATUS must keep
    exactly DONE, ERROR and FATAL, and descriptors queued before and pushed
    after the late response must be removed with NOT_STARTED. After a reset
    of the engine with its memory the same job runs bit-exact."""
    if variant not in DRAIN_LATE_CASES:
        raise SystemExit(f"unknown drain_late variant {variant}")
    spec = DRAIN_LATE_CASES[variant]
    mode = {spec["mode"]: 1}
    reference = plan.job(0x40, spec["width"], spec["height"], groups=spec["groups"],
                         dmin=spec["dmin"], **mode)
    victim = plan.clone(reference, 0x41)
    queued = plan.job(0x42, 64, 4, groups=3, dmin=4, **mode)
    late = plan.job(0x43, 64, 4, groups=1)
    again = plan.clone(reference, 0x44)

    # The reference gives the job length, and its status stays at the head
    # of the queue while D_WATCHDOG is taken from its S_CYCLES
    plan.push(reference)
    plan.started(reference, model.CAUSE_OK, "ok")
    word = status_word(reference.tag, model.CAUSE_OK, eight=top.is_eight(reference),
                       coarse=top.is_coarse(reference))
    plan.script.append(f"status {word:08x} 00000000")
    plan.script.append(f"crc {reference.tag}")
    plan.script.append(f"hold_{spec['hold']}burst {spec['ids']:02x} {spec['nth']}")
    for address, value in sorted(model.desc_registers(victim).items()):
        if address != 0x094:
            plan.script.append(f"w {address:03x} {value:08x}")
    numerator, denominator = spec["watchdog"]
    plan.script.append(f"w_cycles 094 {numerator} {denominator} 0")
    plan.script.append("w 0a0 00000001")
    plan.push(queued)
    plan.script.append("w 118 00000001")
    plan.script.append("w 014 0000001f")
    plan.script.append(f"wait_job {victim.tag:02x} early")

    # Time-out with the response still held: halted, the bus not idle
    plan.started(victim, model.CAUSE_DRAIN_TIMEOUT)
    plan.status(victim, model.CAUSE_DRAIN_TIMEOUT, log=False)
    plan.script.append(f"r 010 {STATUS_BUSY_IDLE_HALTED:08x} {STATUS_HALTED:08x}")
    plan.script.append(f"r 014 0000001f {IRQ_HALTED:08x}")
    plan.script.append("ecc_check")
    plan.checks.append(("status", queued.tag, model.CAUSE_NOT_STARTED))
    plan.status(queued, model.CAUSE_NOT_STARTED, log=False)

    # The late response, then a few hundred cycles for anything it disturbs
    plan.script.append(f"release_{spec['hold']}burst")
    plan.script.append("wait_idle")
    plan.script.append("wait 200")
    plan.script.append("ecc_check")
    plan.script.append(f"r 014 0000001f {IRQ_HALTED:08x}")
    plan.script.append(f"r 010 00000777 {STATUS_HALTED_IDLE:08x}")
    plan.push(late)
    plan.checks.append(("status", late.tag, model.CAUSE_NOT_STARTED))
    plan.status(late, model.CAUSE_NOT_STARTED, log=False)
    plan.script.append("wait 100")
    plan.script.append(f"r 010 00000777 {STATUS_HALTED_IDLE:08x}")
    plan.script.append(f"r 014 0000001f {IRQ_HALTED:08x}")
    log_word = 1 << 31 | victim.tag << 8 | model.CAUSE_DRAIN_TIMEOUT
    plan.script.append(f"r 020 ffffffff {log_word:08x}")
    plan.script.append("ecc_check")

    # Reset with the memory, then the same job of the same mode
    plan.script.append("reset_all")
    plan.push(again)
    plan.started(again, model.CAUSE_OK, "ok")
    plan.status(again, model.CAUSE_OK, check_crc=True)
    plan.script.append("ecc_check")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=6, help="jobs of a campaign")
    parser.add_argument("--out", required=True)
    parser.add_argument("--skip", type=int, help="writes to the RAM before the flip, for ecc cases")
    parser.add_argument("--features", choices=("none", "all", "random"), default="none",
                        help="feature enables of every job: none, all five, or a random set per job")
    args = parser.parse_args()

    plan = Plan(args.seed, args.features)
    case, _, argument = args.case.partition(":")
    if case == "bus":
        case_bus_error(plan, argument)
    elif case == "watchdog":
        case_watchdog(plan)
    elif case == "watchdog_sweep":
        case_watchdog_sweep(plan)
    elif case == "abort":
        case_abort(plan)
    elif case == "abort_race":
        case_abort_race(plan)
    elif case == "abort_aw_hold":
        case_abort_aw_hold(plan)
    elif case == "drain_timeout":
        case_drain_timeout(plan)
    elif case == "stop_reset":
        case_stop_reset(plan)
    elif case == "ecc":
        case_ecc(plan, argument, args.skip)
    elif case == "campaign":
        case_campaign(plan, args.jobs)
    elif case == "bad_desc_queue":
        case_bad_desc_queue(plan)
    elif case == "spec_regs":
        case_spec_regs(plan)
    elif case == "meet":
        case_meet(plan)
    elif case == "overlap":
        case_overlap(plan)
    elif case == "abort_idle":
        case_abort_idle(plan)
    elif case == "abort_take":
        case_abort_take(plan)
    elif case == "irq_fatal":
        case_irq_fatal(plan)
    elif case == "mid_row":
        case_mid_row(plan, argument)
    elif case == "eight":
        {"bus": case_eight_bus, "watchdog": case_eight_watchdog, "abort": case_eight_abort,
         "switch": case_eight_switch,
         "switch_read": case_eight_switch_read, "ecc_a": lambda plan: case_eight_ecc(plan, "a"),
         "ecc_b": lambda plan: case_eight_ecc(plan, "b")}[argument](plan)
    elif case == "coarse":
        {"bus": case_coarse_bus, "watchdog": case_coarse_watchdog, "abort": case_coarse_abort,
         "switch": case_coarse_switch, "switch_read": case_coarse_switch_read,
         "bad_desc": case_coarse_bad_desc}[argument](plan)
    elif case == "drain_late":
        case_drain_late(plan, argument)
    elif case == "phase":
        {"bus": case_phase_bus, "bus_queued": lambda plan: case_phase_bus(plan, queued=True),
         "watchdog": case_phase_watchdog, "abort": case_phase_abort}[argument](plan)
    else:
        raise SystemExit(f"unknown case {args.case}")
    plan.follower(0xE0)
    plan.write(args.out)


if __name__ == "__main__":
    main()
