"""Host flows of the top-level cases (scripts for the testbench) and the checks after a run."""

import pathlib
import re
import struct
from dataclasses import dataclass, field

import rzf_fp64
import rzf_model as rm
import top_jobs as tj

# Registers (Interface, Register map)
ID, BUILD_CFG, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE = 0x000, 0x008, 0x010, 0x014, 0x018, 0x01C
RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_HEAD, RING_TAIL = 0x020, 0x024, 0x028, 0x02C, 0x030
JOBS_DONE, LAST_STATUS, LAST_ERR_LO, LAST_ERR_HI = 0x034, 0x038, 0x03C, 0x040
PERF_CTRL, PERF_BUSY, PERF_MACS = 0x200, 0x208, 0x240
FAULT_STATUS, FAULT_CAUSE, FAULT_CORRECTED, FAULT_RECOVERED, FAULT_REFETCHED = 0x100, 0x104, 0x108, 0x10C, 0x110
FAULT_ECC_ADDR, SCRUB_INTERVAL, SELFTEST, INJ_CTRL, INJ_MASK, INJ_ADDR = 0x114, 0x120, 0x124, 0x128, 0x12C, 0x130
WATCHDOG_LIMIT = 0x118
SAFETY_READS = (FAULT_STATUS, FAULT_CAUSE, FAULT_CORRECTED, FAULT_RECOVERED, FAULT_REFETCHED, FAULT_ECC_ADDR,
                INJ_CTRL, SELFTEST)
ID_VALUE = 0x525A4641
LS_PAIRS = 5  # lockstep pairs of the full build: sequencer, read DMA, write DMA, softmax, normalizer
# SELFTEST fields, one bit per comparator: the five pairs and the job queue's controller comparison
SELFTEST_COMPARATORS = 0x3F
SELFTEST_PASS_SHIFT, SELFTEST_FAIL_SHIFT = 8, 16
FC_SELFTEST = 8
# Cycles after a pair's self-test pulse in which its class 8 event must fall: after its report window
# (to S + 139), by the end of its visit (S + 148) with room for the event queue, and well before the
# next pair's report window
SELFTEST_EVENT_FIRST, SELFTEST_EVENT_END = 140, 160

CTRL_ENABLE, CTRL_STOP, CTRL_RESET, CTRL_RESUME = 1, 2, 4, 8
ST_BUSY, ST_HALTED, ST_RESETTING, ST_FATAL, ST_EMPTY = 1, 2, 4, 8, 16
IRQ_DONE, IRQ_ERROR, IRQ_HALT, IRQ_FATAL, IRQ_FAULT, IRQ_DOORBELL = 1, 2, 4, 8, 16, 32
IRQ_ALL = 0x3F
SLVERR = 2

READ_ERROR, WRITE_ERROR = rm.ST_READ_ERROR, rm.ST_WRITE_ERROR
STATUS_NAMES = {"ok": rm.ST_OK, "uncorrectable": rm.ST_UNCORRECTABLE, "fatal": rm.ST_FATAL}
# Cycles after an error response (or the fatal indication) within which a request of the job may
# still rise, the specification's bound (Interface, Response errors)
ABORT_CYCLES = 4
RING_BASE = 0xA5_4321_0000
DATA_BASE = 0x3_0000_0000
DESC_BYTES = 128
BEAT = 64
MULTIPLIERS = 2048
CYCLES_WORD = 6
DESC_TAKE_CYCLES = 3  # descriptor check stages, last beat to the earliest take
FAULT_FATAL_BIT = 1 << 8
CAUSE_FATAL_MASK = 0x00FF0F00
AXI_MAX_BEATS = 64
# Cycles to wait after a fatal job's record, in which the engine must stay quiet
FATAL_SETTLE = 2000
FLIP_LIST = pathlib.Path(__file__).resolve().parents[1] / "tb" / "tb_flip_list.svh"
PARAMS_FILE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "include" / "rzf_params.vh"
# Windows of the flip landing checks, in cycles: a Q operand is fed to the PE rows a few cycles
# after its read, and the output array uses a P buffer from its fill to the end of the slice
Q_FEED_WINDOW = 8
OUT_BUSY_BEFORE = 48
OUT_BUSY_AFTER = 96
# Cycles from a scratchpad read in stage 1 to its error report (Read DMA and Scratchpad pipelines)
SPAD_REPORT_WINDOW = 8
# Fields of the interface log printed in hexadecimal (the slice commands)
IFACE_HEX_FIELDS = {"slc": (0,), "sc": (1,), "p": (1,)}


@dataclass
class Case:
    name: str
    config: str
    flow: str
    seed: int
    image: tj.Image
    jobs: list = field(default_factory=list)
    script: list = field(default_factory=list)
    plusargs: dict = field(default_factory=dict)
    max_cycles: int = 100000
    ring_base: int = RING_BASE
    ring_log2: int = 3
    perf: dict = None
    checks: list = field(default_factory=list)  # callables (case, run) -> list of problems
    error_ranges: list = field(default_factory=list)  # (R or W, first byte, last byte, scope)
    slow_ranges: list = field(default_factory=list)  # (first byte, last byte, read latency)
    safety: "Safety" = None
    write_once: bool = False  # no output byte may be written twice


@dataclass
class Safety:
    """What the fault collector, the fault registers and the victim job's record must show."""

    events: dict = field(default_factory=dict)  # class -> (least, most)
    corrected: tuple = (0, 0)
    recovered: tuple = (0, 0)
    refetched: tuple = (0, 0)
    status: int = rm.ST_OK
    fatal: bool = False
    selftest: int = 0  # FAULT_STATUS self-test bits
    ecc_addr: int = None
    dont_care: int = 0  # FAULT_STATUS bits the specification leaves open for the case
    injections: list = field(default_factory=list)
    victim: int = 0
    flip: dict = None
    fault_bits: int = 0  # FAULT_STATUS bits required beyond those of the event classes
    cause: dict = None  # class and unit of the fatal fault in FAULT_CAUSE
    watchdog: int = None  # WATCHDOG_LIMIT programmed before the doorbell
    landing: list = field(default_factory=list)  # where the first event must fall in the port traces
    lost: dict = None  # baseline job and, if given, the most cycles the victim may take beyond it
    tiles: dict = None  # the most key tiles that one recovery of the victim may run again
    last_inject_fatal: bool = False  # the last injection request is the fatal one (check_fatal_inject)
    records_recovered: tuple = None  # RECOVERIES summed over every record, when not the victim's alone
    coincide: dict = None  # checksum kind and the cycles from its first failure to the first bus error
    quiet_after: str = None  # "record" (the victim's) or a script mark, after which no event may come
    reset_lag: tuple = None  # cycles from the first event to the engine reset written after it

    def least(self, fault_class):
        return self.events.get(fault_class, (0, 0))[0]

    def fault_status(self):
        value = rm.fault_status(fault_class for fault_class, (least, _) in self.events.items() if least > 0)
        if self.corrected[0] > 0:
            value |= rm.fault_status([rm.FC_CORRECTED])
        if self.refetched[0] > 0:
            value |= rm.fault_status([rm.FC_REFETCH])
        if self.fatal:
            value |= rm.fault_status([rm.FC_FATAL])
        return value | self.selftest | self.fault_bits

    def open_bits(self):
        """Bits that may read either way: those of classes that may or may not raise an event, unless
        a fatal end or a counter already requires them, and the case's own."""
        value = 0
        for fault_class, (least, most) in self.events.items():
            if least == 0 and most > 0:
                value |= rm.fault_status([fault_class])
        if self.refetched[0] != self.refetched[1]:
            value |= rm.fault_status([rm.FC_REFETCH])
        return value & ~self.fault_status() | self.dont_care

    def any_event(self):
        return any(least > 0 for least, _ in self.events.values())


def span(value):
    return tuple(value) if isinstance(value, (list, tuple)) else (value, value)


def make_safety(values):
    safety = Safety()
    if not values:
        return safety
    safety.events = {int(key): span(count) for key, count in values.get("events", {}).items()}
    for name in ("corrected", "recovered", "refetched"):
        setattr(safety, name, span(values.get(name, 0)))
    safety.status = STATUS_NAMES[values.get("status", "ok")]
    safety.fatal = safety.status == rm.ST_FATAL
    safety.selftest = values.get("selftest", 0)
    safety.ecc_addr = values.get("ecc_addr")
    safety.dont_care = values.get("dont_care", 0)
    safety.injections = values.get("inject", [])
    safety.victim = values.get("victim", 0)
    safety.flip = values.get("flip")
    safety.fault_bits = values.get("fault_bits", 0)
    safety.cause = values.get("cause")
    safety.watchdog = values.get("watchdog")
    safety.landing = values.get("landing", [])
    safety.lost = values.get("lost")
    safety.tiles = values.get("tiles")
    safety.last_inject_fatal = values.get("last_inject_fatal", False)
    if "records_recovered" in values:
        safety.records_recovered = span(values["records_recovered"])
    safety.coincide = values.get("coincide")
    safety.quiet_after = values.get("quiet_after")
    if "reset_lag" in values:
        safety.reset_lag = span(values["reset_lag"])
    return safety


@dataclass
class Outcome:
    passed: bool = True
    details: list = field(default_factory=list)
    cycles: int = 0
    ulp_share: float = None
    worst_ratio: float = None
    lse_ratio: float = None
    perf_text: str = ""
    breakdown: list = field(default_factory=list)
    model_seconds: float = 0.0
    sim_seconds: float = 0.0

    def fail(self, text):
        self.passed = False
        self.details.append(text)

    def summary_line(self, case):
        parts = [f"{'PASS' if self.passed else 'FAIL'} {case.name:<24}", f"{self.cycles:>9} cycles",
                 f"sim {self.sim_seconds:6.1f} s", f"model {self.model_seconds:5.1f} s"]
        if self.worst_ratio is not None:
            parts.append(f"error {self.worst_ratio:5.3f} of bound")
        if self.lse_ratio is not None:
            parts.append(f"LSE {self.lse_ratio:5.3f} of bound")
        if self.ulp_share is not None:
            parts.append(f"within 1 ulp {100 * self.ulp_share:5.1f}%")
        if self.perf_text:
            parts.append(self.perf_text)
        return "  ".join(parts)


# ----------------------------------------------------------------------------
# Script helpers


class Script:
    def __init__(self):
        self.lines = []

    def add(self, text):
        self.lines.append(text)

    def write(self, addr, value, strb=None, resp=None):
        text = f"write {addr:03x} {value:x}"
        if strb is not None or resp is not None:
            text += f" {strb if strb is not None else 0xF:x}"
        if resp is not None:
            text += f" {resp:x}"
        self.add(text)

    def read(self, addr, value=None, mask=None, resp=None):
        text = f"read {addr:03x}"
        if value is not None:
            text += f" {value & 0xFFFFFFFF:x}"
            if mask is not None or resp is not None:
                text += f" {mask if mask is not None else 0xFFFFFFFF:x}"
            if resp is not None:
                text += f" {resp:x}"
        self.add(text)

    def poll(self, addr, mask, value, timeout):
        self.add(f"poll {addr:03x} {mask:x} {value:x} {timeout:x}")

    def poll_ne(self, addr, mask, value, timeout):
        self.add(f"poll_ne {addr:03x} {mask:x} {value:x} {timeout:x}")


def ring_setup(script, case, ctrl=CTRL_ENABLE):
    script.read(ID, ID_VALUE)
    script.read(BUILD_CFG, build_cfg_value(case.config))
    script.write(RING_BASE_LO, case.ring_base & 0xFFFFFFFF)
    script.write(RING_BASE_HI, case.ring_base >> 32)
    script.write(RING_SIZE, case.ring_log2)
    script.read(RING_SIZE, case.ring_log2)
    script.write(IRQ_ENABLE, IRQ_ALL)
    script.write(CTRL, ctrl)


def build_cfg_value(config):
    # K/V slots in [11:8], largest head dimension / 16 in [23:16]
    return tj.build_cfg_bits(config) | (4 << 8) | (8 << 16)


def slot_addr(case, index):
    return case.ring_base + (index % (1 << case.ring_log2)) * DESC_BYTES


def place_descriptor(case, job, index):
    job.desc_addr = slot_addr(case, index)
    case.image.write(job.desc_addr, job.desc_bytes)


def memw_descriptor(script, case, job, index):
    addr = slot_addr(case, index)
    job.desc_addr = addr
    for half in range(2):
        chunk = job.desc_bytes[half * BEAT : (half + 1) * BEAT]
        script.add(f"memw {addr + half * BEAT:010x} {tj.line_hex(chunk)}")


def ring_index(case, position):
    return position % (1 << (case.ring_log2 + 1))


def expected_irq(jobs):
    """IRQ_STATUS value and mask after a list of completed jobs."""
    value, mask = 0, IRQ_ALL
    errors = [job for job in jobs if job_status(job) != rm.ST_OK]
    done_ok = any(job.spec.irq for job in jobs if job_status(job) == rm.ST_OK)
    if errors:
        value |= IRQ_ERROR
    if done_ok:
        value |= IRQ_DONE
    elif any(job.desc.irq_on_done for job in errors):
        mask &= ~IRQ_DONE
    return value, mask


def job_status(job):
    if job.expected_error is not None:
        return job.expected_error
    if job.expected_status is not None:
        return job.expected_status
    return job.expected.status


def last_status_check(case, job):
    """LAST_STATUS value and mask for the last completed job, with the
    RECOVERED and CORRECTED bits that the case's faults put into its record."""
    if job.expected_error is not None or job.expected_status is not None:
        return job_status(job), 0xFF
    value = struct.unpack_from("<I", job.expected.completion)[0] & ~RECOVERY_BITS
    mask = 0xFFFFFFFF
    if case.safety is not None and case.safety.flip:
        # Whether a flip is caught is decided after the run, from the events and the record
        mask &= ~RECOVERY_BITS
    (least, most), corrected = job_recovery(case, job)
    if least > 0:
        value |= rm.CPL_RECOVERED
    elif most > 0:
        mask &= ~rm.CPL_RECOVERED
    if corrected:
        value |= rm.CPL_CORRECTED
    return value, mask


def safety_irq(case):
    """IRQ_STATUS bits and don't-care mask from the case's fault expectation."""
    safety = case.safety
    value = IRQ_FAULT if safety.any_event() or safety.selftest else 0
    open_mask = 0
    if not value and (safety.flip or any(most > 0 for _, most in safety.events.values())):
        open_mask |= IRQ_FAULT
    if safety.fatal:
        value |= IRQ_FATAL
    return value, open_mask


def safety_reads(script):
    for addr in SAFETY_READS:
        script.read(addr)


def closing(script, case, completed, jobs_done, irq_served=False, irq_extra=0):
    value, mask = (0, IRQ_ALL) if irq_served else expected_irq(completed)
    fault_value, fault_open = safety_irq(case)
    value |= irq_extra | fault_value
    mask &= ~fault_open
    script.read(IRQ_STATUS, value, mask)
    script.write(IRQ_STATUS, IRQ_ALL)
    script.add("irq_level 0")
    script.read(JOBS_DONE, jobs_done)
    last_value, last_mask = last_status_check(case, completed[-1])
    script.read(LAST_STATUS, last_value, last_mask)
    script.read(LAST_ERR_LO)
    script.read(LAST_ERR_HI)
    script.read(STATUS, ST_EMPTY, 0x1F)
    safety_reads(script)
    script.add("bus_idle")
    script.add("finish")


# ----------------------------------------------------------------------------
# Case construction


def job_cycles(job):
    """Generous cycle budget for one job under random backpressure."""
    spec = job.spec
    tiles = -(-spec.len_k // 16)
    subs = spec.heads * -(-spec.len_q // 16)
    period = max(spec.d // 4, 16)
    blocks = spec.kv_heads * -(-spec.len_q // (128 // spec.group))
    return 6 * subs * tiles * period + 1500 * blocks * max(tiles, 1) // 4 + 8000


def make_jobs(case, entry, alloc):
    jobs = []
    for position, values in enumerate(entry.get("jobs", [])):
        fields = {key: value for key, value in values.items() if key not in ("role", "random")}
        if "random" in values:
            spec = tj.random_spec(values["random"], case.config)
        else:
            spec = tj.JobSpec.from_dict(fields)
        job = tj.build_job(f"{case.name}.{position}", spec, case.image, alloc, tag=0x7A00 + position)
        job.role = values.get("role", "exact")
        jobs.append(job)
    return jobs


def make_case(entry):
    name = entry["name"]
    config = entry.get("config", "full")
    case = Case(
        name=name,
        config=config,
        flow=entry.get("flow", "ring"),
        seed=entry.get("seed", tj.case_seed(name)),
        image=tj.Image(),
        plusargs=dict(entry.get("plusargs", {})),
        ring_log2=entry.get("ring_log2", 3),
    )
    case.safety = make_safety(entry.get("safety"))
    if case.safety.quiet_after:
        case.checks.append(check_quiet_after)
    if case.safety.reset_lag:
        case.checks.append(check_reset_lag)
    if case.safety.tiles:
        case.plusargs["slice_log"] = 1
    case.write_once = entry.get("write_once", False)
    if entry.get("every_write_exact", False):
        case.checks.append(check_every_write)
    if entry.get("writes_open", False):
        case.checks.append(check_writes_open)
    if entry.get("error_writes_exact", False):
        case.checks.append(check_error_writes)
    alloc = tj.Allocator(DATA_BASE + (tj.case_seed(name) % 64) * 0x100_0000)
    case.jobs = make_jobs(case, entry, alloc)
    for slow in entry.get("slow_reads", []):
        case.slow_ranges += slow_ranges(case.jobs[slow.get("job", 0)].desc, slow)
    if "flip_flop" in case.plusargs:
        case.plusargs["flip_index"] = flip_index(case.plusargs.pop("flip_flop"))
    FLOWS[case.flow](case, entry)
    if case.plusargs.get("flip_slices", 0) < 0:
        case.plusargs["flip_slices"] += slice_count(case.jobs[case.safety.victim].desc)
    case.max_cycles = entry.get("max_cycles", case.max_cycles)
    return case


def tensor_rows(desc, tensor, first, end):
    """Byte ranges of rows [first, end) of a K or V tensor, one per K/V head."""
    base = desc.k_base if tensor == "k" else desc.v_base
    row_stride = desc.k_row_stride if tensor == "k" else desc.v_row_stride
    head_stride = desc.k_head_stride if tensor == "k" else desc.v_head_stride
    element = 1 if (desc.k_e4m3 if tensor == "k" else desc.v_e4m3) else 2
    ranges = []
    for head in range(desc.kv_heads):
        low = base + head * head_stride + first * row_stride
        ranges.append((low, low + (end - first - 1) * row_stride + desc.d * element - 1))
    return ranges


def slow_ranges(desc, slow):
    """Memory ranges answered after a latency of their own: the K and V rows of one key tile."""
    first = slow["tile"] * tj.TILE
    end = min(first + tj.TILE, desc.len_k)
    return [(low, high, slow["cycles"]) for tensor in slow.get("tensors", ["k", "v"])
            for low, high in tensor_rows(desc, tensor, first, end)]


def flip_index(label):
    """Index of a labelled flop in the generated flip list, whose header line names every pick."""
    header = next((line for line in FLIP_LIST.read_text().splitlines() if line.startswith("// flops:")), None)
    if header is None:
        raise RuntimeError("the flip list has no '// flops:' line")
    picks = dict(reversed(item.strip().split(" ", 1)) for item in header[len("// flops:") :].split(","))
    if label not in picks:
        raise RuntimeError(f"flop '{label}' is not in the generated flip list ({', '.join(sorted(picks))})")
    return int(picks[label])


def expect_jobs(case, jobs_with_index):
    for job, index in jobs_with_index:
        tj.expect(job, case.image, tj.build_cfg_bits(case.config), index)
        if job.expected.check_failures:
            raise RuntimeError(f"model checksum comparison failed for {job.name}: {job.expected.check_failures[:3]}")


def budget(case, jobs):
    case.max_cycles = 20000 + sum(job_cycles(job) for job in jobs)
    return case.max_cycles


def flow_ring(case, entry):
    """Post every job with one doorbell and wait for the head to reach the tail."""
    jobs = case.jobs
    if len(jobs) > 1 << case.ring_log2:
        raise ValueError("more jobs than ring slots")
    for position, job in enumerate(jobs):
        place_descriptor(case, job, position)
    expect_jobs(case, [(job, ring_index(case, position)) for position, job in enumerate(jobs)])
    timeout = budget(case, jobs)
    if case.safety.flip and case.safety.fatal:
        flip_fatal(case, timeout)
        return

    script = Script()
    ring_setup(script, case)
    if case.safety.flip:
        script.add("faults 1")
    script.add(f"doorbell {len(jobs):x}")
    only = jobs[0]
    served = len(jobs) == 1 and only.spec.irq and job_status(only) == rm.ST_OK and not case.safety.flip
    if served:
        value, mask = expected_irq(jobs)
        script.add(f"irq {timeout:x} {value:x} {mask:x}")
        script.read(RING_HEAD, 1)
    else:
        script.poll(RING_HEAD, 0x1FFF, ring_index(case, len(jobs)), timeout)
    closing(script, case, jobs, len(jobs), served)
    case.script = script.lines


def flip_fatal(case, timeout):
    """A flip that must end the job with FATAL: the record, the fatal pair and the fault registers."""
    safety = case.safety
    jobs = case.jobs
    if len(jobs) != 1:
        raise ValueError("a fatal flip case runs one job")
    victim = jobs[0]
    victim.role = "status_error"
    victim.expected_status = safety.status

    script = Script()
    ring_setup(script, case)
    script.add("faults 1")
    script.add("doorbell 1")
    script.poll(RING_HEAD, 0x1FFF, 1, timeout)
    script.add("mark fatal_done")
    script.add(f"wait {FATAL_SETTLE:x}")
    script.read(JOBS_DONE, 1)
    script.read(STATUS, ST_FATAL, ST_FATAL | ST_RESETTING)
    script.read(LAST_STATUS, rm.ST_FATAL, 0xFF)
    value, mask = expected_irq(jobs)
    fault_value, fault_open = safety_irq(case)
    script.read(IRQ_STATUS, value | fault_value, mask & ~fault_open)
    script.add("irq_level 1")
    safety_reads(script)
    script.add("bus_idle")
    script.add("finish")
    case.script = script.lines
    case.checks.append(check_flip_made)


def check_flip_made(case, run):
    return [] if run.flips else ["the bit flip was never made"]


def flow_stream(case, entry):
    """A two-slot ring: each job is posted as soon as its slot is free, so the ring wraps."""
    case.ring_log2 = 1
    slots = 1 << case.ring_log2
    jobs = case.jobs
    expect_jobs(case, [(job, ring_index(case, position)) for position, job in enumerate(jobs)])
    timeout = budget(case, jobs)

    script = Script()
    ring_setup(script, case)
    for position, job in enumerate(jobs[:slots]):
        place_descriptor(case, job, position)
    script.add(f"doorbell {min(slots, len(jobs)):x}")
    for position in range(slots, len(jobs)):
        # Slot free once the head has left position - slots
        script.poll_ne(RING_HEAD, 0x1FFF, ring_index(case, position - slots), timeout)
        memw_descriptor(script, case, jobs[position], position)
        script.add(f"doorbell {ring_index(case, position + 1):x}")
    script.poll(RING_HEAD, 0x1FFF, ring_index(case, len(jobs)), timeout)
    closing(script, case, jobs, len(jobs))
    case.script = script.lines


def flow_stop_on_error(case, entry):
    """The queue halts after the failing job and resumes on RESUME."""
    jobs = case.jobs
    failing = next(position for position, job in enumerate(jobs) if job.role == "desc_error")
    for position, job in enumerate(jobs):
        place_descriptor(case, job, position)
    expect_jobs(case, [(job, ring_index(case, position)) for position, job in enumerate(jobs)])
    if job_status(jobs[failing]) == rm.ST_OK:
        raise ValueError("the failing job of a stop-on-error case is accepted by the model")
    timeout = budget(case, jobs)

    script = Script()
    ring_setup(script, case, CTRL_ENABLE | CTRL_STOP)
    script.add(f"doorbell {len(jobs):x}")
    script.poll(STATUS, ST_HALTED, ST_HALTED, timeout)
    script.read(RING_HEAD, failing + 1)
    value, mask = expected_irq(jobs[: failing + 1])
    script.read(IRQ_STATUS, value | IRQ_HALT, mask)
    script.add("wait 3000")
    script.read(RING_HEAD, failing + 1)
    script.read(STATUS, ST_HALTED, ST_HALTED)
    script.add("mark resume")
    script.write(CTRL, CTRL_ENABLE | CTRL_STOP | CTRL_RESUME)
    script.read(CTRL, CTRL_ENABLE | CTRL_STOP, 0xF)
    script.poll(RING_HEAD, 0x1FFF, len(jobs), timeout)
    script.read(STATUS, 0, ST_HALTED)
    closing(script, case, jobs, len(jobs), irq_extra=IRQ_HALT)
    case.script = script.lines
    case.checks.append(lambda case, run: check_after_mark(case, run, "resume", jobs[failing + 1 :]))


def flow_bus_error(case, entry):
    """The first job meets SLVERR on a chosen range; the next job must run normally."""
    jobs = case.jobs
    side = entry["error"]["side"]
    victim = jobs[0]
    victim.expected_error = READ_ERROR if side == "R" else WRITE_ERROR
    for position, job in enumerate(jobs):
        place_descriptor(case, job, position)
    expect_jobs(case, [(job, ring_index(case, position)) for position, job in enumerate(jobs)])
    case.error_ranges = [bus_error_range(victim.desc, entry["error"])]
    timeout = budget(case, jobs)

    script = Script()
    ring_setup(script, case)
    script.add(f"doorbell {len(jobs):x}")
    script.poll(RING_HEAD, 0x1FFF, len(jobs), timeout)
    closing(script, case, jobs, len(jobs))
    case.script = script.lines
    case.checks.append(check_last_error_address)


def bus_error_range(desc, error):
    """The memory's error range for a case's error entry: side, first and last byte, and a scope, which
    is empty for every burst that touches the range, "beat" for single read beats, or "burst N" for
    the N-th burst of that side that touches it. An entry with "burst" and no "at" fails the N-th
    data write of the job, counted over its outputs and log-sum-exp."""
    side = error["side"]
    where = error.get("at")
    nth = error.get("burst")
    if nth is not None and error.get("beat", False):
        raise ValueError("an error entry fails single beats or one burst, not both")
    scope = f"burst {nth}" if nth is not None else "beat" if error.get("beat", False) else ""
    if nth is not None and not where:
        if side != "W":
            raise ValueError("a counted burst without an address is a data write")
        lo, hi = output_span(desc)
        if lo <= desc.completion + BEAT - 1 and desc.completion <= hi:
            raise ValueError("the completion record lies inside the job's output span")
        return side, lo, hi, scope
    if where:
        lo = error_line(desc, where)
        hi = lo + BEAT - 1
    elif side == "R":
        row = error.get("key", 16)
        lo = desc.k_base + row * desc.k_row_stride
        hi = lo + desc.d * 2 - 1
    else:
        row = error.get("row", 3)
        lo = desc.o_base + row * desc.o_row_stride
        hi = lo + desc.d * (4 if desc.out_fp32 else 2) - 1
    if scope == "beat" and side != "R":
        raise ValueError("only a read error can fail single beats")
    return side, lo, hi, scope


def output_span(desc):
    """First and last byte of a job's outputs and log-sum-exp."""
    heads = desc.kv_heads * desc.group
    width = 4 if desc.out_fp32 else 2
    low = desc.o_base
    high = desc.o_base + (heads - 1) * desc.o_head_stride + (desc.len_q - 1) * desc.o_row_stride + desc.d * width - 1
    if desc.lse:
        low = min(low, desc.lse_base)
        high = max(high, desc.lse_base + (heads - 1) * desc.lse_head_stride + 4 * desc.len_q - 1)
    return low, high


def error_line(desc, where):
    """The 64-byte line of a tensor of the job that the memory fails: the line around one byte (head,
    row and byte), a line by its place among the tensor's lines in address order ("line", negative from
    the end), or the line on either side of a 4 KiB boundary inside the tensor's rows ("page", the
    boundary's number, with "edge" first or last). A burst never crosses 4 KiB, so the line after a
    boundary is the first beat of a burst and the line before it a last beat. A shift moves the line
    on by whole lines, to a middle beat for example."""
    tensor = where["tensor"]
    if "line" in where or "page" in where:
        lines = sorted(tensor_lines(desc)[tensor])
        if "line" in where:
            return lines[where["line"]]
        inside = set(lines)
        pages = [line for line in lines if line % 4096 == 0 and line - BEAT in inside]
        if where["page"] >= len(pages):
            raise ValueError(f"the {tensor} rows cross only {len(pages)} 4 KiB boundaries")
        first = pages[where["page"]]
        line = (first if where.get("edge", "first") == "first" else first - BEAT) + where.get("shift", 0) * BEAT
        if line not in inside:
            raise ValueError(f"line {line:010x} is not a {tensor} line of the job")
        return line
    head, row, byte = where.get("head", 0), where.get("row", 0), where.get("byte", 0)
    if tensor == "lse":
        addr = desc.lse_base + head * desc.lse_head_stride + 4 * row + byte
    else:
        addr = (getattr(desc, f"{tensor}_base") + head * getattr(desc, f"{tensor}_head_stride")
                + row * getattr(desc, f"{tensor}_row_stride") + byte)
    return addr - addr % BEAT


def flow_reset(case, entry):
    """rst_n or engine reset, idle or in the middle of a job, then a clean job. A case's first injection
    is armed before the doorbell, and with events_before the engine reset waits for that many
    fault-collector events, so that it meets the recovery they started."""
    kind = entry["reset"]  # rst_idle, rst_mid, engine_idle, engine_mid
    first, second = case.jobs
    mid = kind.endswith("_mid")
    engine = kind.startswith("engine")
    first.role = "abandoned" if mid else "exact"
    second_base = case.ring_base + 0x10000 if not engine else case.ring_base
    place_descriptor(case, first, 0)
    # Either reset clears the ring pointers, so the second job is at index 0 again
    expect_jobs(case, [(first, 0), (second, 0)])
    timeout = budget(case, [first, second])

    script = Script()
    ring_setup(script, case)
    injection = case.safety.injections[0] if case.safety.injections else None
    if injection is not None:
        # A fault in the first job, whose recovery the reset can then meet
        script.add("faults 1")
        script.write(SCRUB_INTERVAL, 0)
        arm(script, dict(injection))
    script.add("doorbell 1")
    if mid and "events_before" in entry:
        script.add(f"wait_fc {entry['events_before']:x} {job_cycles(first):x}")
    elif mid and "write_beats_before" in entry:
        # A reset in the middle of a drain, which a slow W channel keeps open
        if "w_ready" in entry:
            script.add(f"wait_w 1 {timeout:x}")
            script.add(f"w_ready {entry['w_ready']:x}")
        script.add(f"wait_w {entry['write_beats_before']:x} {timeout:x}")
    elif mid:
        script.add(f"wait_ar {entry.get('reads_before', 6):x} {timeout:x}")
    else:
        script.poll(RING_HEAD, 0x1FFF, 1, timeout)
        script.read(JOBS_DONE, 1)

    if not engine:
        script.add(f"reset {entry.get('reset_cycles', 5):x}")
        # Served once the synchronized reset is released
        script.read(ID, ID_VALUE)
        for addr, value in ((CTRL, 0), (STATUS, ST_EMPTY), (IRQ_STATUS, 0), (IRQ_ENABLE, 0), (RING_BASE_LO, 0),
                            (RING_BASE_HI, 0), (RING_SIZE, 1), (RING_HEAD, 0), (RING_TAIL, 0), (JOBS_DONE, 0),
                            (LAST_STATUS, 0)):
            script.read(addr, value)
        case.ring_base = second_base
        place_descriptor(case, second, 0)
        ring_setup(script, case)
    else:
        script.write(CTRL, CTRL_ENABLE | CTRL_RESET)
        if mid:
            script.read(STATUS, ST_RESETTING, ST_RESETTING)
            # A doorbell during the reset is overwritten by the clear; other registers are served
            script.add("doorbell 2")
            script.write(IRQ_ENABLE, 0x2F)
            script.read(IRQ_ENABLE, 0x2F)
        script.poll(STATUS, ST_RESETTING, 0, timeout)
        script.add("bus_idle")
        for addr, value, mask in ((CTRL, CTRL_ENABLE, 0xF), (RING_HEAD, 0, None), (RING_TAIL, 0, None),
                                  (RING_SIZE, case.ring_log2, None), (RING_BASE_LO, case.ring_base & 0xFFFFFFFF, None),
                                  (RING_BASE_HI, case.ring_base >> 32, None), (STATUS, ST_EMPTY, 0x1F),
                                  (IRQ_ENABLE, 0x2F if mid else IRQ_ALL, None), (JOBS_DONE, 0, None),
                                  (LAST_STATUS, 0, None)):
            script.read(addr, value, mask)
        script.write(IRQ_ENABLE, IRQ_ALL)
        if "w_ready" in entry:
            script.add(f"w_ready {case.plusargs.get('w_ready_pct', 80):x}")
        script.add("mark repost")
        memw_descriptor(script, case, second, 0)

    script.add("doorbell 1")
    script.poll(RING_HEAD, 0x1FFF, 1, timeout)
    completed = [second] if mid or not engine else [first, second]
    value, mask = expected_irq(completed)
    fault_value, fault_open = safety_irq(case)
    script.read(IRQ_STATUS, value | fault_value, mask & ~fault_open)
    script.write(IRQ_STATUS, IRQ_ALL)
    script.add("irq_level 0")
    last_value, last_mask = last_status_check(case, second)
    script.read(LAST_STATUS, last_value, last_mask)
    script.read(STATUS, ST_EMPTY, 0x1F)
    safety_reads(script)
    script.add("bus_idle")
    script.add("finish")
    case.script = script.lines
    if not engine:
        case.ring_base = RING_BASE


def post_first_job(script, case, job, timeout, status_mask):
    """After an engine reset has emptied the ring: post one job at index 0, wait for its record and
    read back its interrupt, counts and status, ending the script."""
    memw_descriptor(script, case, job, 0)
    script.add("doorbell 1")
    script.poll(RING_HEAD, 0x1FFF, 1, timeout)
    value, mask = expected_irq([job])
    script.read(IRQ_STATUS, value, mask)
    script.write(IRQ_STATUS, IRQ_ALL)
    script.add("irq_level 0")
    script.read(JOBS_DONE, 1)
    last_value, last_mask = last_status_check(case, job)
    script.read(LAST_STATUS, last_value, last_mask)
    script.read(STATUS, ST_EMPTY, status_mask)
    safety_reads(script)
    script.add("bus_idle")
    script.add("finish")


def flow_reset_fetch(case, entry):
    """An engine reset written a set number of cycles after the AR of a descriptor fetch, so that its
    start falls around the fetch's last beat: with the queue idle ("idle", the descriptor of job 0),
    or while job 0 runs ("prefetch", the descriptor of job 1). The reset clears the ring indices and
    both descriptors (Interface, Engine reset), so no job runs from the fetched descriptor, nothing is
    fetched until software rings again, and the job it then posts at index 0 runs bit-exact."""
    kind = entry["reset_fetch"]
    jobs = case.jobs
    if kind == "idle":
        fetched, after = jobs
        running = None
    elif kind == "prefetch":
        running, fetched, after = jobs
    else:
        raise ValueError(f"unknown reset_fetch kind '{kind}'")
    posted = [job for job in (running, fetched) if job is not None]
    for position, job in enumerate(posted):
        place_descriptor(case, job, position)
        job.role = "abandoned"
    expect_jobs(case, [(job, position) for position, job in enumerate(posted)] + [(after, 0)])
    timeout = budget(case, jobs)

    # Descriptor beats answered after a fixed latency and back to back, so that the wait below puts
    # the reset's start at a known distance from the fetch's last beat
    slot = fetched.desc_addr
    case.slow_ranges.append((slot, slot + DESC_BYTES - 1, entry.get("desc_latency", 40)))
    case.plusargs.setdefault("r_valid_pct", 100)
    case.plusargs.setdefault("ar_ready_pct", 100)

    script = Script()
    ring_setup(script, case)
    script.add(f"doorbell {len(posted):x}")
    script.add(f"wait_ar_in {slot:x} {slot + DESC_BYTES:x} {timeout:x}")
    script.add(f"wait {entry['reset_wait']:x}")
    script.write(CTRL, CTRL_ENABLE | CTRL_RESET)
    if running is not None:
        # The running job's drain keeps the reset going for tens of cycles
        script.read(STATUS, ST_RESETTING, ST_RESETTING)
    script.poll(STATUS, ST_RESETTING, 0, timeout)
    script.add("bus_idle")
    for addr, value, mask in ((CTRL, CTRL_ENABLE, 0xF), (RING_HEAD, 0, None), (RING_TAIL, 0, None),
                              (STATUS, ST_EMPTY, 0x1F), (JOBS_DONE, 0, None), (LAST_STATUS, 0, None),
                              (IRQ_STATUS, 0, None)):
        script.read(addr, value, mask)
    # Nothing may be fetched or run from the ring while it is empty
    script.add(f"wait {entry.get('quiet_cycles', 2000):x}")
    script.read(STATUS, ST_EMPTY, 0x1F)
    script.read(RING_HEAD, 0)
    script.add("bus_idle")
    script.add("mark repost")
    post_first_job(script, case, after, timeout, 0x1F)
    case.script = script.lines
    case.checks.append(lambda case, run: check_reset_fetch(case, run, entry, posted, fetched, after))


def check_reset_fetch(case, run, entry, posted, fetched, after):
    """Where the reset's start fell against the fetch's last beat, and the ports from the reset to the
    repost: no request at all once the reset's bound has passed, no input of the jobs posted before the
    reset read after it, and exactly one descriptor read, of index 0, after the repost."""
    problems = []
    if len(run.engine_resets) != 1 or "repost" not in run.marks:
        return ["reset_fetch: the engine reset or the repost mark is missing from the log"]
    start, repost = run.engine_resets[0], run.marks["repost"]
    slot = fetched.desc_addr
    fetches = [cycle for cycle, _, addr, _, _, _ in run.ar if addr == slot and cycle < start]
    ends = [cycle for cycle, addr in run.read_ends if addr == slot and fetches and cycle > fetches[-1]]
    if not fetches or not ends:
        problems.append(f"reset_fetch: no fetch of the descriptor at {slot:010x} before the reset, or it "
                        f"never completed")
    else:
        lag = start - ends[0]
        low, high = span(entry["landing"])
        if not low <= lag <= high:
            problems.append(f"reset_fetch: the reset was written {lag} cycles after the fetch's last beat "
                            f"(cycle {ends[0]}), expected {low} to {high}")
    late = [(kind, cycle, addr) for kind, trace in (("AR", run.ar), ("AW", run.aw))
            for cycle, _, addr, _, _, since in trace if start + ABORT_CYCLES < since and cycle < repost]
    if late:
        kind, cycle, addr = late[0]
        problems.append(f"reset_fetch: {len(late)} requests between the reset's bound (cycle "
                        f"{start + ABORT_CYCLES}) and the repost (cycle {repost}), first {kind} {addr:010x} "
                        f"at cycle {cycle}; expected none")
    inputs = set()
    for job in posted:
        inputs |= tj.allowed_reads(job.desc)
    inputs -= tj.allowed_reads(after.desc)
    used = [(cycle, addr) for cycle, _, addr, beats, _, since in run.ar if since > start + ABORT_CYCLES
            and any(line in inputs for line in burst_lines(addr, beats))]
    if used:
        cycle, addr = used[0]
        problems.append(f"reset_fetch: {len(used)} reads of a job posted before the reset after its bound, "
                        f"first {addr:010x} at cycle {cycle}; expected none")
    ring = [(cycle, addr) for cycle, _, addr, _, _, _ in run.ar
            if cycle > repost and case.ring_base <= addr < case.ring_base + (DESC_BYTES << case.ring_log2)]
    if [addr for _, addr in ring] != [case.ring_base]:
        problems.append(f"reset_fetch: descriptor reads after the repost at "
                        f"{', '.join(f'{addr:010x}' for _, addr in ring) or 'none'}; expected one, of index 0 "
                        f"at {case.ring_base:010x}")
    return problems


def flow_regs_reset(case, entry):
    """Reset values of every register, and SLVERR on unmapped offsets."""
    safety = tj.CONFIGS[case.config]["safety"]
    script = Script()
    values = {
        ID: ID_VALUE, 0x004: 0x00010000, BUILD_CFG: build_cfg_value(case.config), CTRL: 0, STATUS: ST_EMPTY,
        IRQ_STATUS: 0, IRQ_ENABLE: 0, RING_BASE_LO: 0, RING_BASE_HI: 0, RING_SIZE: 1, RING_HEAD: 0,
        RING_TAIL: 0, JOBS_DONE: 0, LAST_STATUS: 0, LAST_ERR_LO: 0, LAST_ERR_HI: 0,
        0x100: 0, 0x104: 0, 0x108: 0, 0x10C: 0, 0x110: 0, 0x114: 0,
        0x118: 0x100 if safety else 0, 0x11C: 0x100 if safety else 0, 0x120: 0x400 if safety else 0,
        0x124: 0, 0x128: 0, 0x12C: 0, 0x130: 0, PERF_CTRL: 0,
    }
    for offset in range(0x208, 0x248, 4):
        values[offset] = 0
    for addr, value in values.items():
        script.read(addr, value)
    for addr in (0x00C, 0x044, 0x0FC, 0x134, 0x204, 0x248, 0xFFC):
        script.read(addr, 0, None, SLVERR)
    script.add("irq_level 0")
    script.add("finish")
    case.script = script.lines
    case.max_cycles = 20000


def flow_regs_access(case, entry):
    """Byte strobes, read-only and unmapped writes, field masks, ring size rules, doorbell overflow."""
    script = Script()
    script.write(RING_BASE_LO, 0x12345680)
    script.read(RING_BASE_LO, 0x12345680)
    script.write(RING_BASE_LO, 0xAABBCCDD, 0x4)
    script.read(RING_BASE_LO, 0x12BB5680)
    script.write(RING_BASE_LO, 0xFFFFFFFF)
    script.read(RING_BASE_LO, 0xFFFFFF80)
    script.write(RING_BASE_HI, 0xFFFFFFFF)
    script.read(RING_BASE_HI, 0xFF)
    script.write(RING_SIZE, 0)
    script.read(RING_SIZE, 1)
    script.write(RING_SIZE, 13)
    script.read(RING_SIZE, 12)
    script.write(RING_SIZE, 5)
    script.read(RING_SIZE, 5)
    script.write(IRQ_ENABLE, 0xFFFFFFFF)
    script.read(IRQ_ENABLE, IRQ_ALL)
    script.write(IRQ_ENABLE, 0, 0x1)
    script.read(IRQ_ENABLE, 0)
    # Read-only and unmapped writes
    script.write(ID, 0, None, 0)
    script.read(ID, ID_VALUE)
    script.write(RING_HEAD, 7, None, 0)
    script.read(RING_HEAD, 0)
    script.write(0x044, 0x1, None, SLVERR)
    script.write(0x204, 0x1, None, SLVERR)
    script.write(PERF_CTRL, 1)
    script.read(PERF_CTRL, 0)
    # Ring pointers with the queue disabled: a legal tail, then one that overfills
    script.write(RING_SIZE, 1)
    script.write(RING_TAIL, 2)
    script.read(RING_TAIL, 2)
    script.read(STATUS, 0, 0x1F)
    script.write(IRQ_ENABLE, IRQ_DOORBELL)
    script.write(RING_TAIL, 3)
    script.read(RING_TAIL, 2)
    script.add(f"irq 100 {IRQ_DOORBELL:x} {IRQ_ALL:x}")
    script.add("irq_level 0")
    # Ring writes ignored while enabled; RING_SIZE clears the pointers
    script.write(RING_SIZE, 1)
    script.read(RING_TAIL, 0)
    script.read(RING_HEAD, 0)
    script.write(CTRL, CTRL_ENABLE | CTRL_STOP)
    script.read(CTRL, CTRL_ENABLE | CTRL_STOP)
    script.write(RING_SIZE, 4)
    script.read(RING_SIZE, 1)
    script.write(RING_BASE_LO, 0x1000)
    script.read(RING_BASE_LO, 0xFFFFFF80)
    script.write(CTRL, 0)
    script.read(CTRL, 0)
    script.read(STATUS, ST_EMPTY, 0x1F)
    if tj.CONFIGS[case.config]["safety"]:
        script.write(0x118, 0x20)
        script.read(0x118, 0x20)
        script.write(0x11C, 0x1234)
        script.read(0x11C, 0x1234)
    safety_reads(script)
    script.add("finish")
    case.script = script.lines
    case.max_cycles = 20000


def counted_run(case):
    """One job with the counters cleared before it and read after it."""
    jobs = case.jobs
    place_descriptor(case, jobs[0], 0)
    expect_jobs(case, [(jobs[0], 0)])
    timeout = budget(case, jobs)

    script = Script()
    ring_setup(script, case, 0)
    script.write(PERF_CTRL, 1)
    script.write(CTRL, CTRL_ENABLE)
    script.add("doorbell 1")
    value, mask = expected_irq(jobs)
    script.add(f"irq {timeout:x} {value:x} {mask:x}")
    script.write(CTRL, 0)
    script.add("perf")
    script.read(RING_HEAD, 1)
    script.read(STATUS, ST_EMPTY, 0x1F)
    safety_reads(script)
    script.add("bus_idle")
    script.add("finish")
    case.script = script.lines


def flow_perf(case, entry):
    """One large job with an ideal memory; throughput from the counters and from the cycle count."""
    case.perf = {"target": entry["target"], "kind": entry.get("kind", "ci")}
    case.plusargs.setdefault("rd_latency", 200)
    counted_run(case)


# Counters of the array work, read by the script's perf line (Interface, Performance counters)
PERF_SCORE, PERF_OUT = 0x210, 0x218


def flow_counters(case, entry):
    """One job on a memory without backpressure, then the array counters against the work that the
    model's schedule gives: d/4 cycles of each array per slice, d/2 units of 1,024 multiply-accumulates."""
    for name in ("ar_ready_pct", "r_valid_pct", "aw_ready_pct", "w_ready_pct", "b_valid_pct"):
        case.plusargs.setdefault(name, 100)
    counted_run(case)
    case.checks.append(check_counters)


def check_counters(case, run):
    desc = case.jobs[0].desc
    slices = slice_count(desc)
    want = {PERF_SCORE: ("PERF_SCORE", slices * desc.d // 4), PERF_OUT: ("PERF_OUT", slices * desc.d // 4),
            PERF_MACS: ("PERF_MACS", slices * desc.d // 2)}
    problems = []
    for addr, (name, value) in want.items():
        if addr not in run.perf:
            problems.append(f"{name} missing from the log")
        elif run.perf[addr] != value:
            problems.append(f"{name} {run.perf[addr]}, expected {value} ({slices} slices at d = {desc.d})")
    return problems


def slice_count(desc):
    """Slices the job issues in a fault-free run, from the model's schedule."""
    total = 0
    for kv_head in range(desc.kv_heads):
        for subs in rm._query_blocks(desc, kv_head):
            tiles = max((sub.tiles for sub in subs), default=0)
            total += sum(1 for tile in range(tiles) for sub in subs if tile < sub.tiles)
    return total


def inj_ctrl(target, unit, delay):
    return 1 | (target & 0x7) << 1 | (unit & 0xFF) << 8 | (delay & 0xFFFF) << 16


def arm(script, injection, previous=None):
    """Program one injection; a re-arm writes only INJ_CTRL when mask and address are unchanged, so that
    it lands within a rollback."""
    addr = injection.get("word", 0) | injection.get("region", 0) << 16 | injection.get("group", 0) << 24
    mask = injection.get("mask", 0)
    if previous is None or (previous.get("mask", 0), previous.get("addr")) != (mask, addr):
        script.write(INJ_MASK, mask)
        script.write(INJ_ADDR, addr)
    injection["addr"] = addr
    script.write(INJ_CTRL, inj_ctrl(injection["target"], injection.get("unit", 0), injection.get("delay", 0)))


# Script waits that time a later injection (events, slice issues, AR requests, W beats, completed jobs)
INJECTION_TRIGGERS = ("after_events", "after_slices", "after_reads", "after_write_beats", "after_injects",
                      "after_read_of", "after_jobs")
# Testbench forces of one write's sub-block instead of a register injection
MISDIRECT_KINDS = {"ml": 0, "o": 1}


def flow_inject(case, entry):
    """Injections through the registers into a job that must still finish as the model says, or end
    with the expected status; a job behind a fatal one must never run. With an error entry the first
    job also meets SLVERR on a chosen range and must end with the bus error."""
    jobs = case.jobs
    safety = case.safety
    victim = jobs[safety.victim]
    error = entry.get("error")
    if error is not None:
        if safety.victim != 0 or safety.status != rm.ST_OK:
            raise ValueError("a bus error meets the first job, whose status is then the bus error")
        victim.expected_error = READ_ERROR if error["side"] == "R" else WRITE_ERROR
    for position, job in enumerate(jobs):
        place_descriptor(case, job, position)
    expect_jobs(case, [(job, ring_index(case, position)) for position, job in enumerate(jobs)])
    if error is not None:
        case.error_ranges = [bus_error_range(victim.desc, error)]
        case.checks.append(check_last_error_address)
    if safety.coincide:
        case.checks.append(check_coincidence)
    timeout = budget(case, jobs) * 2
    case.max_cycles = timeout + 10000
    if safety.status != rm.ST_OK:
        victim.role = "status_error"
        victim.expected_status = safety.status
    for job in jobs[safety.victim + 1 :] if safety.fatal else []:
        job.role = "untouched"
        job.possible = set()
        job.read_lines = set()

    script = Script()
    ring_setup(script, case)
    script.add("faults 1")
    # The victim's input lines, for a trigger on an open data read
    lines = tj.allowed_reads(victim.desc)
    if lines:
        script.add(f"data_reads {min(lines):x} {max(lines) + BEAT:x}")
    script.write(SCRUB_INTERVAL, 0)
    if safety.watchdog is not None:
        script.write(WATCHDOG_LIMIT, safety.watchdog)
    pending = [dict(injection) for injection in safety.injections]
    previous = None
    armed = 0
    deferred = INJECTION_TRIGGERS + ("misdirect", "seq_cmp_at_release", "until_fatal")
    if pending and not any(trigger in pending[0] for trigger in deferred):
        previous = pending.pop(0)
        arm(script, previous)
        armed += 1
    script.add(f"doorbell {len(jobs):x}")
    # An event or slice count that never comes ends the wait within one job's time
    wait_limit = job_cycles(victim)
    for injection in pending:
        if "after_events" in injection:
            script.add(f"wait_fc {injection['after_events']:x} {wait_limit:x}")
        elif "after_slices" in injection:
            after = injection["after_slices"]
            if after < 0:
                after += slice_count(victim.desc)
            script.add(f"wait_slices {after:x} {wait_limit:x}")
        elif "after_reads" in injection:
            script.add(f"wait_ar {injection['after_reads']:x} {wait_limit:x}")
        elif "after_write_beats" in injection:
            script.add(f"wait_w {injection['after_write_beats']:x} {wait_limit:x}")
        elif "after_injects" in injection:
            # Armed again as soon as the earlier request has been sent
            script.add(f"wait_inject {injection['after_injects']:x} {wait_limit:x}")
        elif "after_jobs" in injection:
            script.poll(RING_HEAD, 0x1FFF, ring_index(case, injection["after_jobs"]), wait_limit)
        if "after_read_of" in injection:
            # Then the next read request of one key tile's K rows
            tile = injection["after_read_of"]
            low, _ = tensor_rows(victim.desc, "k", tile * tj.TILE, (tile + 1) * tj.TILE)[0]
            high = low + tj.TILE * victim.desc.k_row_stride
            script.add(f"wait_ar_in {low:x} {high:x} {wait_limit:x}")
        if "until_fatal" in injection:
            ctrl = inj_ctrl(injection["target"], injection.get("unit", 0), injection.get("delay", 0))
            script.add(f"inject_until_fatal {ctrl:x} {timeout:x} {injection['until_fatal']:x}")
            continue
        if "seq_cmp_at_release" in injection:
            script.add(f"seq_cmp_at_release {wait_limit:x}")
            continue
        if "tb" in injection:
            # A testbench operation instead of the injection registers
            script.add(injection["tb"])
            continue
        if "misdirect" in injection:
            kind = MISDIRECT_KINDS[injection["misdirect"]]
            script.add(f"misdirect {kind:x} {injection['from']:x} {injection['to']:x} {wait_limit:x}")
            continue
        # A hold keeps the state that the trigger found (reads outstanding, a burst part-sent) until
        # the request has been sent at the next slice issue
        held = "hold_reads" in injection or injection.get("hold_writes", False)
        if "hold_reads" in injection:
            script.add(f"hold_reads {injection['hold_reads']:x}")
        if injection.get("hold_writes", False):
            script.add("hold_writes")
        arm(script, injection, previous)
        armed += 1
        if held:
            script.add(f"wait_inject {armed:x} {wait_limit:x}")
            script.add("release")
        previous = injection
    if safety.landing:
        case.checks.append(check_landing)

    if safety.fatal:
        done = safety.victim + 1
        script.poll_ne(RING_HEAD, 0x1FFF, ring_index(case, safety.victim), timeout)
        script.add("mark fatal_done")
        script.add("wait 4000")
        script.read(RING_HEAD, ring_index(case, done))
        script.read(JOBS_DONE, done)
        script.read(STATUS, ST_FATAL, ST_FATAL | ST_RESETTING)
        script.read(LAST_STATUS, rm.ST_FATAL, 0xFF)
        value, mask = expected_irq(jobs[:done])
        fault_value, fault_open = safety_irq(case)
        script.read(IRQ_STATUS, value | fault_value, mask & ~fault_open)
        safety_reads(script)
        script.add("bus_idle")
        script.add("finish")
    else:
        script.poll(RING_HEAD, 0x1FFF, ring_index(case, len(jobs)), timeout)
        # Testbench operations once every job has completed (a recovery cost, for example)
        for line in entry.get("after_done", []):
            script.add(line)
        closing(script, case, jobs, len(jobs))
    case.script = script.lines


def flow_selftest(case, entry):
    """Self-test while idle, then a clean job; or, with doorbell_after, the job's doorbell that many
    cycles after the self-test's start, so that the queue takes it during the walk, and then the
    while_job testbench operations."""
    jobs = case.jobs
    for position, job in enumerate(jobs):
        place_descriptor(case, job, position)
    expect_jobs(case, [(job, ring_index(case, position)) for position, job in enumerate(jobs)])
    timeout = budget(case, jobs)
    during = entry.get("doorbell_after")
    if during is not None:
        # Room for the ring poll to time out and the registers to be read after it
        case.max_cycles = timeout + 10000

    script = Script()
    ring_setup(script, case)
    script.add("faults 1")
    script.write(SCRUB_INTERVAL, 0)
    script.write(SELFTEST, 1)
    if during is not None:
        script.add(f"wait {during:x}")
        script.add(f"doorbell {len(jobs):x}")
        # Testbench operations, [name, numbers...], while the job and the walks run; an
        # ["arm", target, unit, delay] step programs the injection registers there instead
        for step in entry.get("while_job", []):
            if step[0] == "arm":
                target, unit, delay = step[1:]
                arm(script, {"target": target, "unit": unit, "delay": delay, "mask": 1})
                continue
            script.add(" ".join([step[0]] + [f"{value:x}" for value in step[1:]]))
        script.poll(RING_HEAD, 0x1FFF, ring_index(case, len(jobs)), timeout)
    script.poll(SELFTEST, 1, 0, 2000)
    fails = entry.get("selftest_fail")
    if fails is not None:
        # Comparators that must fail (pairs numbered 1 to 5 as in INJ_CTRL); every other one passes,
        # and only those send their class 8 event
        bits = sum(1 << (unit - 1) for unit in fails)
        entry = dict(entry, selftest_reg=(SELFTEST_COMPARATORS & ~bits) << SELFTEST_PASS_SHIFT
                     | bits << SELFTEST_FAIL_SHIFT)
        case.checks.append(lambda case, run: check_selftest_events(run, fails))
    if "selftest_reg" in entry:
        # PASS and FAIL bits per comparator
        script.read(SELFTEST, entry["selftest_reg"])
    if "flip_index" in case.plusargs:
        case.checks.append(check_flip_made)
    safety = case.safety
    script.read(FAULT_STATUS, safety.fault_status(), ~safety.open_bits() & 0xFFF)
    if safety.recovered == (0, 0):
        script.read(FAULT_RECOVERED, 0)
    if during is None:
        script.read(STATUS, ST_EMPTY, 0x1F)
        script.add(f"doorbell {len(jobs):x}")
        script.poll(RING_HEAD, 0x1FFF, ring_index(case, len(jobs)), timeout)
    closing(script, case, jobs, len(jobs))
    case.script = script.lines


def check_selftest_events(run, fails):
    """One class 8 event at the end of each pair's visit, and none for a pair that must fail."""
    pulses = {}
    for line in run.lines:
        if line.startswith("TB SELFTEST_PULSE"):
            _, _, bits, cycle = line.split()
            for unit in range(1, LS_PAIRS + 1):
                if int(bits, 2) >> (unit - 1) & 1:
                    pulses[unit] = int(cycle.split("=")[1])
    problems = []
    for unit in range(1, LS_PAIRS + 1):
        if unit not in pulses:
            problems.append(f"no self-test pulse of pair {unit} in the log")
            continue
        first, end = pulses[unit] + SELFTEST_EVENT_FIRST, pulses[unit] + SELFTEST_EVENT_END
        seen = [cycle for cycle, fault_class in run.events if fault_class == FC_SELFTEST and first <= cycle < end]
        want = 0 if unit in fails else 1
        if len(seen) != want:
            problems.append(f"pair {unit}: {len(seen)} class 8 events in cycles {first} to {end - 1} after its "
                            f"pulse in cycle {pulses[unit]}, expected {want}")
    return problems


def flow_fatal_reset(case, entry):
    """Injections make the first job fatal; an engine reset then clears the fatal state and a second
    job, posted after the reset at ring index 0, must complete as the model says."""
    victim, follower = case.jobs
    safety = case.safety
    if not safety.fatal or safety.victim != 0:
        raise ValueError("a fatal_reset case needs a fatal expectation on its first job")
    victim.role = "status_error"
    victim.expected_status = safety.status
    place_descriptor(case, victim, 0)
    # The reset clears the ring pointers, so the second job is at index 0 as well
    expect_jobs(case, [(victim, 0), (follower, 0)])
    timeout = budget(case, case.jobs) * 2
    case.max_cycles = timeout + 10000
    wait_limit = job_cycles(victim)

    script = Script()
    ring_setup(script, case)
    script.add("faults 1")
    script.write(SCRUB_INTERVAL, 0)
    injections = [dict(injection) for injection in safety.injections]
    previous = injections.pop(0)
    arm(script, previous)
    script.add("doorbell 1")
    for injection in injections:
        script.add(f"wait_fc {injection['after_events']:x} {wait_limit:x}")
        arm(script, injection, previous)
        previous = injection

    # Fatal: record written, queue stopped, interrupt raised, AXI quiet
    script.poll(RING_HEAD, 0x1FFF, 1, timeout)
    script.add("mark fatal_done")
    script.add(f"wait {FATAL_SETTLE:x}")
    script.read(STATUS, ST_FATAL, ST_FATAL | ST_BUSY | ST_RESETTING)
    script.read(LAST_STATUS, rm.ST_FATAL, 0xFF)
    script.read(JOBS_DONE, 1)
    script.read(IRQ_STATUS, IRQ_ERROR | IRQ_FATAL | IRQ_FAULT, IRQ_ERROR | IRQ_FATAL | IRQ_FAULT | IRQ_HALT)
    script.add("irq_level 1")
    script.read(FAULT_STATUS, FAULT_FATAL_BIT, FAULT_FATAL_BIT)
    if safety.cause:
        script.read(FAULT_CAUSE, cause_value(safety.cause), CAUSE_FATAL_MASK)
    script.add("bus_idle")

    # Engine reset: the fatal state clears and the queue takes descriptors again
    script.add("mark engine_reset")
    script.write(CTRL, CTRL_ENABLE | CTRL_RESET)
    script.poll(STATUS, ST_RESETTING, 0, timeout)
    script.add("bus_idle")
    # STATUS.FATAL is left open: the register map calls it sticky until rst_n, while the fault
    # classes let an engine reset clear the fatal state
    script.read(STATUS, ST_EMPTY, ST_EMPTY | ST_BUSY | ST_HALTED | ST_RESETTING)
    script.read(RING_HEAD, 0)
    script.read(RING_TAIL, 0)
    script.write(IRQ_STATUS, IRQ_ALL)
    script.add("irq_level 0")
    script.add("mark restart")
    post_first_job(script, case, follower, timeout, ST_EMPTY | ST_BUSY | ST_HALTED | ST_RESETTING)
    case.script = script.lines
    case.checks.append(check_fatal_cleared)


def cause_value(cause):
    return (cause["class"] & 0xF) << 8 | (cause["unit"] & 0xFF) << 16


FLOWS = {
    "inject": flow_inject,
    "fatal_reset": flow_fatal_reset,
    "selftest": flow_selftest,
    "ring": flow_ring,
    "stream": flow_stream,
    "stop_on_error": flow_stop_on_error,
    "bus_error": flow_bus_error,
    "reset": flow_reset,
    "reset_fetch": flow_reset_fetch,
    "regs_reset": flow_regs_reset,
    "regs_access": flow_regs_access,
    "perf": flow_perf,
    "counters": flow_counters,
}


def write_inputs(case, paths):
    with open(paths["script"], "w") as handle:
        handle.write(f"# {case.name}\n")
        handle.write("\n".join(case.script) + "\n")
    with open(paths["image"], "w") as handle:
        for side, lo, hi, scope in case.error_ranges:
            handle.write(f"E {side} {lo:010x} {hi:010x}{' ' + scope if scope else ''}\n")
        for lo, hi, latency in case.slow_ranges:
            handle.write(f"L {lo:010x} {hi:010x} {latency}\n")
        for addr, data in case.image.lines():
            handle.write(f"M {addr:010x} {tj.line_hex(data)}\n")


# ----------------------------------------------------------------------------
# Results of a run


@dataclass
class Run:
    code: int = None
    result: str = None
    lines: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    reads: list = field(default_factory=list)  # (addr, data, resp, cycle)
    marks: dict = field(default_factory=dict)
    doorbells: list = field(default_factory=list)
    perf: dict = field(default_factory=dict)
    cycles: int = 0
    beats: list = field(default_factory=list)  # (cycle, addr, strb, data, err)
    ar: list = field(default_factory=list)  # (cycle, id, addr, beats, err)
    aw: list = field(default_factory=list)
    b: list = field(default_factory=list)  # (cycle, id, addr, resp)
    image: dict = field(default_factory=dict)  # final value of every written byte
    written_at: dict = field(default_factory=dict)  # line address -> cycles of writes
    byte_writes: dict = field(default_factory=dict)  # byte address -> number of writes
    events: list = field(default_factory=list)  # (cycle, class) from the fault collector
    fatal_cycle: int = None
    engine_resets: list = field(default_factory=list)  # cycles at which an engine reset was written
    fatal_clear_cycle: int = None
    flips: list = field(default_factory=list)
    injects: list = field(default_factory=list)  # cycles of the fault manager's injection requests
    read_errors: list = field(default_factory=list)  # (cycle, burst address)
    read_ends: list = field(default_factory=list)  # (cycle, burst address) of every last read beat
    read_beats: list = field(default_factory=list)  # (cycle, line, resp) of every read beat (+trace_beats)
    check_fails: list = field(default_factory=list)  # (cycle, score or out) of failing checksum reports
    flip_cycle: int = None
    iface: list = field(default_factory=list)  # (kind, cycle, fields) from the flip build's interface log


def parse_run(paths, code):
    run = Run(code=code)
    if paths["log"].is_file():
        run.lines = paths["log"].read_text(errors="replace").splitlines()
    for line in run.lines:
        # An assertion's own report carries the simulation time in front
        if line.startswith("TB ERROR") or re.match(r"(\[\d+\] )?%(Error|Fatal)", line):
            run.errors.append(line)
        elif line.startswith("TB RESULT"):
            run.result = line
            match = re.search(r"cycles=(\d+)", line)
            run.cycles = int(match.group(1)) if match else 0
        elif line.startswith("TB READ"):
            _, _, addr, data, resp, cycle = line.split()
            run.reads.append((int(addr, 16), int(data, 16), int(resp), int(cycle.split("=")[1])))
        elif line.startswith("TB MARK"):
            _, _, name, cycle = line.split()
            run.marks[name] = int(cycle.split("=")[1])
        elif line.startswith("TB DOORBELL"):
            _, _, _, cycle = line.split()
            run.doorbells.append(int(cycle.split("=")[1]))
        elif line.startswith("TB PERF"):
            _, _, addr, value, _ = line.split()
            run.perf[int(addr, 16)] = int(value)
        elif line.startswith("TB FC_EVENT"):
            _, _, fault_class, cycle = line.split()
            run.events.append((int(cycle.split("=")[1]), int(fault_class.split("=")[1])))
        elif line.startswith("TB ENGINE_RESET"):
            run.engine_resets.append(int(line.split()[2].split("=")[1]))
        elif line.startswith("TB FC_FATAL_CLEAR"):
            run.fatal_clear_cycle = int(line.split()[2].split("=")[1])
        elif line.startswith("TB FC_FATAL"):
            run.fatal_cycle = int(line.split()[2].split("=")[1])
        elif line.startswith("TB FLIP"):
            run.flips.append(line[len("TB FLIP ") :])
            run.flip_cycle = int(line.split()[-1].split("=")[1])
        elif line.startswith("TB IF "):
            _, _, kind, cycle, *values = line.split()
            hex_fields = IFACE_HEX_FIELDS.get(kind, ())
            run.iface.append((kind, int(cycle), [int(value, 16 if position in hex_fields else 10)
                                                 for position, value in enumerate(values)]))
        elif line.startswith("TB INJECT "):
            run.injects.append(int(line.split()[-1].split("=")[1]))
        elif line.startswith("TB CHECK_FAIL "):
            _, _, kind, _, cycle = line.split()
            run.check_fails.append((int(cycle.split("=")[1]), kind))

    if paths["dump"].is_file():
        for line in paths["dump"].read_text().splitlines():
            fields = line.split()
            if len(fields) != 6 or fields[0] != "W":
                raise ValueError(f"unparsed dump line: {line}")
            cycle, addr, strb, err = int(fields[1]), int(fields[2], 16), int(fields[3], 16), int(fields[5])
            data = int(fields[4], 16).to_bytes(BEAT, "little")
            run.beats.append((cycle, addr, strb, data, err))
            if err:
                continue
            run.written_at.setdefault(addr, []).append(cycle)
            for byte in range(BEAT):
                if strb >> byte & 1:
                    run.image[addr + byte] = data[byte]
                    run.byte_writes[addr + byte] = run.byte_writes.get(addr + byte, 0) + 1

    if paths["trace"].is_file():
        for line in paths["trace"].read_text().splitlines():
            fields = line.split()
            if fields[0] in ("AR", "AW") and len(fields) == 7:
                # cycle, id, address, beats, error range, cycle at which valid rose
                entry = (int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4]), int(fields[5]),
                         int(fields[6]))
                (run.ar if fields[0] == "AR" else run.aw).append(entry)
            elif fields[0] == "B" and len(fields) == 5:
                run.b.append((int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4])))
            elif fields[0] == "RE" and len(fields) == 4:
                run.read_errors.append((int(fields[1]), int(fields[3], 16)))
            elif fields[0] == "RL" and len(fields) == 4:
                run.read_ends.append((int(fields[1]), int(fields[3], 16)))
            elif fields[0] == "RB" and len(fields) == 5:
                run.read_beats.append((int(fields[1]), int(fields[3], 16), int(fields[4])))
            else:
                raise ValueError(f"unparsed trace line: {line}")
    return run


def describe_byte(job, addr):
    """Where an output byte sits: head, row, element."""
    desc = job.desc
    width = 4 if desc.out_fp32 else 2
    for head in range(desc.kv_heads * desc.group):
        base = desc.o_base + head * desc.o_head_stride
        offset = addr - base
        if offset < 0:
            continue
        row, within = divmod(offset, desc.o_row_stride)
        if row < desc.len_q and within < desc.d * width:
            return f"O head {head} row {row} element {within // width}"
    if desc.lse:
        for head in range(desc.kv_heads * desc.group):
            offset = addr - (desc.lse_base + head * desc.lse_head_stride)
            if 0 <= offset < 4 * desc.len_q:
                return f"LSE head {head} row {offset // 4}"
    return "?"


def check_exact(case, job, run, outcome):
    values, conflicts = rm.write_image(job.expected.writes)
    missing, wrong = [], []
    for addr, value in values.items():
        if addr in conflicts:
            continue
        got = run.image.get(addr)
        if got is None:
            missing.append(addr)
        elif got != value:
            wrong.append((addr, got, value))
    if missing:
        outcome.fail(f"{job.name}: {len(missing)} output bytes never written, first at {missing[0]:010x} "
                     f"({describe_byte(job, missing[0])})")
    if wrong:
        addr, got, value = wrong[0]
        outcome.fail(f"{job.name}: {len(wrong)} output bytes differ from the model, first at {addr:010x} "
                     f"({describe_byte(job, addr)}): {got:02x}, expected {value:02x}")
    check_record(case, job, run, outcome, exact=True)


def read_record(job, run):
    addr = job.expected.completion_addr
    record = [run.image.get(addr + byte) for byte in range(BEAT)]
    if any(byte is None for byte in record):
        return None
    return struct.unpack("<16I", bytes(record))


RECORD_NAMES = ["STATUS", "TAG", "INDEX", "MASKED_COUNT", "ERR_ADDR_LO", "ERR_ADDR_HI", "CYCLES", "RECOVERIES"]
RECOVERY_BITS = rm.CPL_RECOVERED | rm.CPL_CORRECTED


def job_recovery(case, job):
    """RECOVERIES range and CORRECTED bit the job's record must carry."""
    safety = case.safety
    if safety is None:
        return (0, 0), False
    if safety.records_recovered is not None:
        # The recovery may fall into either job, and check_records_recovered checks the sum
        corrected = case.jobs.index(job) == safety.victim and safety.corrected[0] > 0
        return (0, safety.records_recovered[1]), corrected
    if case.jobs.index(job) != safety.victim:
        return (0, 0), False
    return safety.recovered, safety.corrected[0] > 0


def check_record(case, job, run, outcome, exact):
    record = read_record(job, run)
    if record is None:
        outcome.fail(f"{job.name}: no completion record at {job.expected.completion_addr:010x}")
        return
    want = struct.unpack("<16I", job.expected.completion)
    (least, most), corrected = job_recovery(case, job)
    if exact:
        for word in range(16):
            if word in (CYCLES_WORD, rm.CPL_RECOVERIES_WORD):
                continue
            mask = ~RECOVERY_BITS & 0xFFFFFFFF if word == 0 else 0xFFFFFFFF
            if record[word] & mask != want[word] & mask:
                name = RECORD_NAMES[word] if word < len(RECORD_NAMES) else f"word {word}"
                outcome.fail(f"{job.name}: completion {name} {record[word]:08x}, expected {want[word]:08x}")
    else:
        status = job.expected_error if job.expected_error is not None else job.expected_status
        if record[0] & 0xFF != status:
            outcome.fail(f"{job.name}: completion status {record[0] & 0xFF:02x}, expected {status:02x}")
        for word in (1, 2):
            if record[word] != want[word]:
                outcome.fail(f"{job.name}: completion {RECORD_NAMES[word]} {record[word]:08x}, expected {want[word]:08x}")
        if job.expected_error is None and (record[4] or record[5]):
            outcome.fail(f"{job.name}: ERR_ADDR {record[5]:02x}{record[4]:08x} in a record without a bus error")
        if any(record[8:]):
            outcome.fail(f"{job.name}: reserved words of the completion record are non-zero")

    # Recovery fields
    recoveries = record[rm.CPL_RECOVERIES_WORD]
    if not least <= recoveries <= most:
        outcome.fail(f"{job.name}: completion RECOVERIES {recoveries}, expected "
                     f"{least if least == most else f'{least} to {most}'}")
    if bool(record[0] & rm.CPL_RECOVERED) != (recoveries > 0):
        outcome.fail(f"{job.name}: completion RECOVERED is {int(bool(record[0] & rm.CPL_RECOVERED))} "
                     f"with RECOVERIES {recoveries}")
    if bool(record[0] & rm.CPL_CORRECTED) != corrected:
        outcome.fail(f"{job.name}: completion CORRECTED is {int(bool(record[0] & rm.CPL_CORRECTED))}, "
                     f"expected {int(corrected)}")
    check_cycles(case, job, run, outcome, record[CYCLES_WORD])


def job_failed(job, run):
    """True when the job's record carries an error status."""
    record = read_record(job, run)
    return record is not None and record[0] & 0xFF != rm.ST_OK


def job_responses(job, run, before, errored):
    """Cycles of the job's data write responses, and with errored of the last beats of its data
    reads, up to cycle before. The queue offers the record only after all of them."""
    lines = job.read_lines or set()
    done = [cycle for cycle, _, addr, _ in run.b
            if cycle < before and addr in (job.possible or ()) and addr != job.expected.completion_addr]
    if errored:
        done += [cycle for cycle, addr in run.read_ends if cycle < before and addr - addr % BEAT in lines]
    return done


def check_cycles(case, job, run, outcome, cycles):
    """CYCLES runs from taking the descriptor to issuing the record, so it is bounded by the port
    events that enclose those two instants, with one cycle either side for the register stages at
    both ends. The take lies after the doorbell, three cycles or more after the descriptor's last
    beat, after the responses that an earlier completed job waited for, and before the job's first
    data read.
    The issue lies after the job's last data write response (and after the last read beat of a job
    that ended in an error) and before the record's AW."""
    record_aw = [cycle for cycle, _, addr, _, _, _ in run.aw if addr == job.expected.completion_addr]
    if not record_aw:
        outcome.fail(f"{job.name}: no AW for the completion record, so CYCLES cannot be checked")
        return
    issue_late = record_aw[-1]
    reads = [cycle for cycle, _, addr, _, _, _ in run.ar if addr == job.desc_addr and cycle < issue_late]
    doorbells = [cycle for cycle in run.doorbells if reads and cycle <= reads[-1]]
    if not reads or not doorbells:
        outcome.fail(f"{job.name}: descriptor read or doorbell missing from the trace, so CYCLES cannot be checked")
        return
    arrivals = [cycle for cycle, addr in run.read_ends if addr == job.desc_addr and reads[-1] < cycle < issue_late]
    lines = job.read_lines or set()
    data_ar = [cycle for cycle, _, addr, _, _, _ in run.ar
               if reads[-1] < cycle < issue_late and addr - addr % BEAT in lines]
    take_late = data_ar[0] if data_ar else issue_late

    # Jobs run one at a time, so an earlier job's responses all come before this take
    earlier = []
    for other in case.jobs[: case.jobs.index(job)]:
        if other.expected is not None and other.role != "abandoned" and read_record(other, run) is not None:
            earlier += job_responses(other, run, take_late, job_failed(other, run))
    take_early = max([doorbells[-1]] + [arrival + DESC_TAKE_CYCLES for arrival in arrivals[-1:]] + earlier)

    done = [cycle for cycle in job_responses(job, run, issue_late, job_failed(job, run)) if cycle > take_early]
    issue_early = max([take_early] + done)
    least, most = issue_early - take_late - 1, issue_late - take_early + 1
    if not max(least, 1) <= cycles <= most:
        outcome.fail(f"{job.name}: completion CYCLES {cycles} outside {max(least, 1)} to {most} "
                     f"(take between {take_early} and {take_late}, issue between {issue_early} and {issue_late})")


def first_bus_error(job, run):
    """Cycle and burst address of the job's first error response, with the burst's trace entry."""
    if job.expected_error == READ_ERROR:
        failing, bursts = run.read_errors, run.ar
    else:
        failing, bursts = [(cycle, addr) for cycle, _, addr, resp in run.b if resp != 0], run.aw
    if not failing:
        return None
    cycle, addr = failing[0]
    burst = next((entry for entry in bursts if entry[2] == addr and entry[0] <= cycle), None)
    return cycle, addr, burst


def check_bus_error(case, job, run, outcome):
    check_record(case, job, run, outcome, exact=False)
    record = read_record(job, run)
    if record is None:
        return
    first = first_bus_error(job, run)
    if first is None:
        outcome.fail(f"{job.name}: no burst met the error range, so the case tested nothing")
        return
    first_cycle, first_addr, burst = first

    # The failing burst must be one that the memory was told to fail
    side = "R" if job.expected_error == READ_ERROR else "W"
    if burst is None:
        outcome.fail(f"{job.name}: no {'AR' if side == 'R' else 'AW'} at {first_addr:010x} before its error "
                     f"response at cycle {first_cycle}")
    else:
        low = burst[2] - burst[2] % BEAT
        high = low + burst[3] * BEAT - 1
        if not any(kind == side and lo <= high and low <= hi for kind, lo, hi, _ in case.error_ranges):
            outcome.fail(f"{job.name}: the first error response, for the burst at {first_addr:010x}, lies outside "
                         f"the case's error range")
        for problem in counted_burst(case, run, side, burst):
            outcome.fail(f"{job.name}: {problem}")

    # Both ERR_ADDR words whole, so the reserved bits of ERR_ADDR_HI count
    err_addr = record[4] | record[5] << 32
    if err_addr != first_addr:
        outcome.fail(f"{job.name}: ERR_ADDR {err_addr:016x}, expected {first_addr:016x}, the burst of the first "
                     f"error response (cycle {first_cycle})")

    # No new request for the job after the error, apart from the completion record
    record_aw = [cycle for cycle, _, addr, _, _, _ in run.aw if addr == job.expected.completion_addr]
    end = record_aw[-1] if record_aw else run.cycles
    ring_bytes = (1 << case.ring_log2) * DESC_BYTES
    late = [(kind, cycle, addr) for kind, trace in (("AR", run.ar), ("AW", run.aw))
            for cycle, _, addr, _, _, since in trace
            if first_cycle + ABORT_CYCLES < since and cycle < end
            and addr != job.expected.completion_addr
            and not (kind == "AR" and case.ring_base <= addr < case.ring_base + ring_bytes)]
    if late:
        kind, cycle, addr = late[0]
        outcome.fail(f"{job.name}: {len(late)} requests issued after the error response at cycle {first_cycle}, "
                     f"first {kind} {addr:010x} at cycle {cycle}; expected none after cycle "
                     f"{first_cycle + ABORT_CYCLES}")


def counted_burst(case, run, side, burst):
    """For an error range that fails its N-th burst: that burst is the one that failed first."""
    problems = []
    for kind, lo, hi, scope in case.error_ranges:
        if kind != side or not scope.startswith("burst "):
            continue
        nth = int(scope.split()[1])
        touching = [entry for entry in (run.ar if side == "R" else run.aw)
                    if entry[2] - entry[2] % BEAT <= hi and lo < entry[2] - entry[2] % BEAT + entry[3] * BEAT]
        if len(touching) < nth:
            problems.append(f"only {len(touching)} bursts touched {lo:010x} to {hi:010x}, so burst {nth} never failed")
        elif touching[nth - 1] != burst:
            cycle, _, addr, beats, _, _ = touching[nth - 1]
            problems.append(f"burst {nth} of the range was {addr:010x} ({beats} beats, cycle {cycle}), but the first "
                            f"error response was for {burst[2]:010x}")
    return problems


def check_writes_open(case, run):
    """The first job had data writes in flight when its abort began: a data write response of the job
    came after its first bus error response, after the first engine reset or after the first fault
    event, whichever the case has. Without one the case did not meet the state it is about."""
    job = case.jobs[0]
    if job.expected_error is not None:
        first = first_bus_error(job, run)
        start, what = (first[0], "its first bus error response") if first else (None, None)
    elif run.engine_resets:
        start, what = run.engine_resets[0], "the engine reset"
    elif run.events:
        start, what = run.events[0][0], "the first fault event"
    else:
        start = None
    if start is None:
        return [f"{job.name}: no bus error, engine reset or fault event, so no abort met open writes"]
    lines = data_lines(case, job)
    later = [cycle for cycle, _, addr, _ in run.b if cycle > start and addr - addr % BEAT in lines]
    if not later:
        return [f"{job.name}: no data write response after {what} (cycle {start}), so no write was open at "
                f"the abort"]
    return []


def check_error_writes(case, run):
    """Every output byte that the first job wrote before its abort, in a burst with an OKAY response,
    carries the model's value."""
    job = case.jobs[0]
    values, conflicts = rm.write_image(job.expected.writes)
    wrong = []
    for cycle, addr, strb, data, err in run.beats:
        if err:
            continue
        for byte in range(BEAT):
            where = addr + byte
            if strb >> byte & 1 and where in values and where not in conflicts and data[byte] != values[where]:
                wrong.append((cycle, where, data[byte], values[where]))
    if wrong:
        cycle, where, got, want = wrong[0]
        return [f"{job.name}: {len(wrong)} written output bytes differ from the model, first at {where:010x} "
                f"({describe_byte(job, where)}) in cycle {cycle}: {got:02x}, expected {want:02x}"]
    return []


def check_abandoned(job, run, outcome):
    addr = job.expected.completion_addr
    if any(addr + byte in run.image for byte in range(BEAT)):
        outcome.fail(f"{job.name}: an abandoned job wrote its completion record")


def check_writes(case, run, outcome):
    possible = set()
    for job in case.jobs:
        if job.possible:
            possible |= job.possible
    stray = sorted(addr for addr in run.image if addr not in possible)
    if stray:
        outcome.fail(f"{len(stray)} bytes written outside every output, first at {stray[0]:010x}")


def check_reads(case, run, outcome):
    allowed = set()
    for job in case.jobs:
        allowed |= job.read_lines or set()
    ring_bytes = max(1 << case.ring_log2, 2) * DESC_BYTES
    rings = {RING_BASE, RING_BASE + 0x10000}
    outside = []
    for cycle, _, addr, beats, _, _ in run.ar:
        first = addr - addr % BEAT
        for beat in range(beats):
            line = first + beat * BEAT
            if line in allowed:
                continue
            if any(base <= line < base + ring_bytes for base in rings):
                continue
            outside.append((cycle, line))
    if outside:
        cycle, line = outside[0]
        outcome.fail(f"{len(outside)} beats read outside the job inputs and the ring, first {line:010x} "
                     f"at cycle {cycle}")


def check_accuracy(case, job, run, outcome):
    """The FP64 bound for every job with finite results; the share within one ulp for Gaussian data."""
    spec = job.spec
    if job_status(job) != rm.ST_OK or job.expected.nan or job.expected.overflow:
        return
    if any(isinstance(poke[4], str) for poke in spec.pokes):
        return
    values, _ = rm.write_image(job.expected.writes)
    writes = []
    for addr in sorted(values):
        if addr in run.image:
            if writes and writes[-1][0] + len(writes[-1][1]) == addr:
                writes[-1][1].append(run.image[addr])
            else:
                writes.append((addr, bytearray([run.image[addr]])))
    measured = rm.JobResult(rm.ST_OK, [(addr, bytes(data)) for addr, data in writes], 0, b"")
    accuracy = rzf_fp64.job_accuracy(job.desc_bytes, case.image.memory, measured)
    if accuracy["worst_ratio"] > 1.0:
        outcome.fail(f"{job.name}: {accuracy['outside']} outputs outside 2^-8 of the weighted mean |V| "
                     f"(worst {accuracy['worst_ratio']:.2f} of the bound)")
    outcome.worst_ratio = max(outcome.worst_ratio or 0.0, accuracy["worst_ratio"])
    if accuracy["lse_worst_ratio"] is not None:
        if accuracy["lse_worst_ratio"] > 1.0:
            outcome.fail(f"{job.name}: {accuracy['lse_outside']} log-sum-exp values outside their bound "
                         f"(worst {accuracy['lse_worst_ratio']:.2f} of the bound)")
        outcome.lse_ratio = max(outcome.lse_ratio or 0.0, accuracy["lse_worst_ratio"])
    if spec.data == "gauss" and not spec.pokes:
        share = accuracy["within_ulp"]
        outcome.ulp_share = share if outcome.ulp_share is None else min(outcome.ulp_share, share)


def last_reads(run):
    reads = {}
    for addr, data, _, _ in run.reads:
        reads[addr] = data
    return reads


def check_safety(case, run, outcome):
    """Fault-collector events, fault registers and the fatal pair against the case's expectation."""
    safety = case.safety
    counts = {}
    for _, fault_class in run.events:
        counts[fault_class] = counts.get(fault_class, 0) + 1
    for fault_class in sorted(set(counts) | set(safety.events)):
        least, most = safety.events.get(fault_class, (0, 0))
        seen = counts.get(fault_class, 0)
        if not least <= seen <= most:
            want = least if least == most else f"{least} to {most}"
            outcome.fail(f"fault collector: {seen} events of class {fault_class}, expected {want}")
    if safety.last_inject_fatal:
        check_fatal_inject(case, run, outcome)
    if safety.records_recovered is not None:
        check_records_recovered(case, run, outcome)
    if safety.fatal and run.fatal_cycle is None:
        outcome.fail("fault collector: no fatal indication (p = 1, n = 0)")
    if not safety.fatal and run.fatal_cycle is not None:
        outcome.fail(f"fault collector: fatal indication at cycle {run.fatal_cycle}")

    if not tj.CONFIGS[case.config]["safety"]:
        return
    reads = last_reads(run)
    missing = [f"{addr:03x}" for addr in SAFETY_READS if addr not in reads]
    if missing:
        outcome.fail(f"fault registers not read back: {', '.join(missing)}")
        return
    status = reads[FAULT_STATUS]
    care = ~safety.open_bits() & 0xFFF
    if status & care != safety.fault_status() & care or status >> 12:
        outcome.fail(f"FAULT_STATUS {status:03x}, expected {safety.fault_status():03x} under {care:03x}")
    for name, addr, (least, most) in (("FAULT_CORRECTED", FAULT_CORRECTED, safety.corrected),
                                      ("FAULT_RECOVERED", FAULT_RECOVERED, safety.recovered),
                                      ("FAULT_REFETCHED", FAULT_REFETCHED, safety.refetched)):
        if not least <= reads[addr] <= most:
            outcome.fail(f"{name} {reads[addr]}, expected {least if least == most else f'{least} to {most}'}")
    cause = reads[FAULT_CAUSE]
    last_class = run.events[-1][1] if run.events else 0
    if cause & 0xF != last_class:
        outcome.fail(f"FAULT_CAUSE class {cause & 0xF}, expected {last_class}, the last event's class")
    if not safety.fatal and cause >> 8 & 0xFFFF:
        outcome.fail(f"FAULT_CAUSE {cause:08x} names a fatal fault in a case without one")
    if safety.fatal and not cause >> 8 & 0xF:
        outcome.fail(f"FAULT_CAUSE {cause:08x} names no fatal class")
    if safety.cause and cause & CAUSE_FATAL_MASK != cause_value(safety.cause):
        outcome.fail(f"FAULT_CAUSE {cause:08x}, expected fatal class {safety.cause['class']} from unit "
                     f"{safety.cause['unit']}")
    if safety.ecc_addr is not None and reads[FAULT_ECC_ADDR] != safety.ecc_addr:
        outcome.fail(f"FAULT_ECC_ADDR {reads[FAULT_ECC_ADDR]:08x}, expected {safety.ecc_addr:08x}")
    if safety.ecc_addr is None and not safety.events and reads[FAULT_ECC_ADDR]:
        outcome.fail(f"FAULT_ECC_ADDR {reads[FAULT_ECC_ADDR]:08x} in a fault-free case")
    if reads[INJ_CTRL] & 1:
        outcome.fail("INJ_CTRL.ARM still set: the injection was never made")
    if reads[SELFTEST] & 1:
        outcome.fail("SELFTEST.START still reads 1")
    if safety.lost:
        check_lost(case, run, outcome)
    if safety.tiles:
        check_tile_span(case, run, outcome)


def check_fatal_inject(case, run, outcome):
    """Pair injections until the fatal end: the last request made the unit fatal, so no class 2 to 5
    event may follow it, and every recovery before it is one class 4 event, one FAULT_RECOVERED count
    and one RECOVERIES count of the victim."""
    if not run.injects:
        outcome.fail("no injection request was sent")
        return
    last = run.injects[-1]
    late = [(cycle, fault_class) for cycle, fault_class in run.events if cycle > last and 2 <= fault_class <= 5]
    if late:
        cycle, fault_class = late[0]
        outcome.fail(f"fault collector: class {fault_class} event at cycle {cycle} for the fatal injection at "
                     f"cycle {last}, expected none")
    recoveries = sum(1 for cycle, fault_class in run.events if cycle <= last and fault_class == rm.FC_LOCKSTEP)
    recovered = last_reads(run).get(FAULT_RECOVERED)
    if recovered is not None and recovered != recoveries:
        outcome.fail(f"FAULT_RECOVERED {recovered}, expected {recoveries}, the recovered mismatches")
    record = read_record(case.jobs[case.safety.victim], run)
    if record is not None and record[rm.CPL_RECOVERIES_WORD] != recoveries:
        outcome.fail(f"completion RECOVERIES {record[rm.CPL_RECOVERIES_WORD]}, expected {recoveries}, "
                     f"the recovered mismatches")


def check_records_recovered(case, run, outcome):
    """RECOVERIES summed over every completion record of the case."""
    least, most = case.safety.records_recovered
    records = [read_record(job, run) for job in case.jobs if job.expected is not None]
    total = sum(record[rm.CPL_RECOVERIES_WORD] for record in records if record is not None)
    if not least <= total <= most:
        outcome.fail(f"completion RECOVERIES {total} over all records, expected "
                     f"{least if least == most else f'{least} to {most}'}")


def check_lost(case, run, outcome):
    """Lost cycles of a recovery: the victim's CYCLES less those of the same job run before it
    without a fault, against the case's limit."""
    lost = case.safety.lost
    baseline = read_record(case.jobs[lost["baseline"]], run)
    victim = read_record(case.jobs[case.safety.victim], run)
    if baseline is None or victim is None:
        outcome.fail("lost cycles: a completion record is missing, so the recovery cannot be timed")
        return
    spent = victim[CYCLES_WORD] - baseline[CYCLES_WORD]
    # A case without a limit reports the figure and leaves the verdict to its other checks
    limit = lost.get("max")
    outcome.breakdown.append(f"lost cycles: {spent} ({victim[CYCLES_WORD]} against {baseline[CYCLES_WORD]} "
                             f"without the fault), " + (f"limit {limit}" if limit is not None else "no limit"))
    if limit is not None and spent > limit:
        outcome.fail(f"lost cycles {spent}, more than {limit}")


def job_slices(run):
    """Slice commands of each job in issue order, from the slice log, split at each job's start."""
    jobs = []
    for line in run.lines:
        if line.startswith("TB JOB_START "):
            jobs.append([])
        elif line.startswith("TB SLC "):
            if not jobs:
                raise ValueError(f"slice issued before any job start: {line}")
            jobs[-1].append(int(line.split()[3], 16))
    return jobs


def check_tile_span(case, run, outcome):
    """Slices run again by each recovery of the victim and the key tiles they span. A slice runs again
    when the same sub-block, rows and tile were issued before in the job; the slices of one recovery
    are issued one after another, and their tiles, numbered in the job's fault-free order, must lie
    within the case's limit."""
    limit = case.safety.tiles.get("max", 2)
    desc = case.jobs[case.safety.victim].desc
    if desc.kv_heads != 1:
        outcome.fail("tile span: needs a victim with one K/V head, whose slices are told apart by rows and keys")
        return
    try:
        jobs = job_slices(run)
    except ValueError as error:
        outcome.fail(f"tile span: {error}")
        return
    if len(jobs) <= case.safety.victim or not jobs[case.safety.victim]:
        outcome.fail("tile span: no slice log of the victim job (+slice_log)")
        return
    fields = cmd_fields()
    per_block = 128 // desc.group

    def field(command, name, width):
        return command >> fields[name] & ((1 << width) - 1)

    order, seen, runs, current = {}, set(), [], []
    for command in jobs[case.safety.victim]:
        row_pos = field(command, "ROWPOS_LSB", 32)
        tile = (row_pos // per_block, field(command, "KEYBASE_LSB", 32))
        key = (field(command, "SUB_LSB", 3), row_pos, tile)
        order.setdefault(tile, len(order))
        if key in seen:
            current.append(tile)
        elif current:
            runs.append(current)
            current = []
        seen.add(key)
    if current:
        runs.append(current)
    want = case.safety.tiles.get("runs")
    spans = []
    for tiles in runs:
        numbers = [order[tile] for tile in tiles]
        spans.append((len(tiles), max(numbers) - min(numbers) + 1))
    outcome.breakdown.append("slices run again: " + (", ".join(f"{count} over {span} key tiles"
                                                           for count, span in spans) or "none"))
    if want is not None and not span(want)[0] <= len(runs) <= span(want)[1]:
        outcome.fail(f"tile span: {len(runs)} recoveries ran slices again, expected {want}")
    for count, tiles in spans:
        if tiles > limit:
            outcome.fail(f"tile span: a recovery ran {count} slices again over {tiles} key tiles, more than {limit}")


def check_fatal_quiet(case, run):
    """After a fatal fault nothing but the victim's own completion record is issued, up to the engine
    reset that clears the fatal state, and no job behind the victim runs unless such a reset came."""
    if run.fatal_cycle is None:
        return []
    victim = case.jobs[case.safety.victim] if case.jobs else None
    record = victim.expected.completion_addr if victim and victim.expected else None
    resets = [cycle for cycle in run.engine_resets if cycle > run.fatal_cycle]
    end = resets[0] if resets else float("inf")
    problems = []
    late = [(kind, cycle, addr) for kind, trace in (("AR", run.ar), ("AW", run.aw))
            for cycle, _, addr, _, _, since in trace
            if run.fatal_cycle + ABORT_CYCLES < since and cycle < end and addr != record]
    if late:
        kind, cycle, addr = late[0]
        problems.append(f"{len(late)} requests issued after the fatal indication at cycle {run.fatal_cycle}"
                        f"{' and before the engine reset' if resets else ''}, first {kind} {addr:010x} at "
                        f"cycle {cycle}; expected none after cycle {run.fatal_cycle + ABORT_CYCLES}")
    for job in case.jobs[case.safety.victim + 1 :] if not resets else []:
        if job.expected is None:
            continue
        if read_record(job, run) is not None or any(job.expected.completion_addr + byte in run.image
                                                    for byte in range(BEAT)):
            problems.append(f"{job.name}: a job behind the fatal one wrote its completion record")
        data = allowed_reads(job)
        used = [cycle for cycle, _, addr, beats, _, _ in run.ar
                if any(addr - addr % BEAT + beat * BEAT in data for beat in range(beats))]
        if used:
            problems.append(f"{job.name}: a job behind the fatal one read its inputs (cycle {used[0]})")
    return problems


def data_lines(case, job):
    """The 64-byte lines of a job's outputs and log-sum-exp that no other job of the case may write."""
    if job.expected is None or not job.possible:
        return set()
    record = job.expected.completion_addr
    own = {addr - addr % BEAT for addr in job.possible if not record <= addr < record + BEAT}
    for other in case.jobs:
        if other is not job and other.possible:
            own -= {addr - addr % BEAT for addr in other.possible}
    return own


def burst_lines(addr, beats):
    first = addr - addr % BEAT
    return [first + beat * BEAT for beat in range(beats)]


def check_after_record(case, run):
    """No data burst of a job, address or beat, comes after its completion record: the record is
    written after every data write of the job has its response (Interface, Completion record)."""
    problems = []
    for job in case.jobs:
        lines = data_lines(case, job)
        record = job.expected.completion_addr if job.expected is not None else None
        record_aw = [cycle for cycle, _, addr, _, _, _ in run.aw if addr == record]
        if not lines or not record_aw:
            continue
        late = [(cycle, addr, beats) for cycle, _, addr, beats, _, _ in run.aw
                if cycle > record_aw[0] and any(line in lines for line in burst_lines(addr, beats))]
        record_beat = next((index for index, beat in enumerate(run.beats) if beat[1] == record), None)
        beats_after = [(cycle, addr) for cycle, addr, _, _, _ in run.beats[record_beat + 1 :]
                       if addr in lines] if record_beat is not None else []
        if late:
            cycle, addr, beats = late[0]
            problems.append(f"{job.name}: {len(late)} data bursts after its completion record (AW at cycle "
                            f"{record_aw[0]}), first AW {addr:010x} of {beats} beats ({describe_byte(job, addr)}) "
                            f"at cycle {cycle}; expected none")
        elif beats_after:
            cycle, addr = beats_after[0]
            problems.append(f"{job.name}: {len(beats_after)} data beats written after its completion record, "
                            f"first {addr:010x} ({describe_byte(job, addr)}) at cycle {cycle}; expected none")
    return problems


def check_engine_reset(case, run):
    """An engine reset issues no new request once written, and a job it abandons writes nothing after
    the reset has ended (Interface, Reset). The end is the first STATUS read with RESETTING clear."""
    problems = []
    for start in run.engine_resets:
        ends = [cycle for addr, data, _, cycle in run.reads if addr == STATUS and cycle > start
                and not data & ST_RESETTING]
        if not ends:
            problems.append(f"engine reset at cycle {start}: no STATUS read with RESETTING clear after it, so "
                            f"its end cannot be checked")
            continue
        end = ends[0]
        late = [(kind, cycle, addr) for kind, trace in (("AR", run.ar), ("AW", run.aw))
                for cycle, _, addr, _, _, since in trace if start + ABORT_CYCLES < since and cycle <= end]
        if late:
            kind, cycle, addr = late[0]
            problems.append(f"{len(late)} requests issued during the engine reset written at cycle {start}, "
                            f"first {kind} {addr:010x} at cycle {cycle}; expected none after cycle "
                            f"{start + ABORT_CYCLES}")
        for job in case.jobs:
            if job.role != "abandoned":
                continue
            lines = data_lines(case, job)
            writes = [(cycle, addr) for cycle, addr, _, _, _ in run.beats if cycle > end and addr in lines]
            writes += [(cycle, addr) for cycle, _, addr, beats, _, _ in run.aw
                       if cycle > end and any(line in lines for line in burst_lines(addr, beats))]
            if writes:
                cycle, addr = min(writes)
                problems.append(f"{job.name}: {len(writes)} writes of the abandoned job after the engine reset "
                                f"ended (cycle {end}), first {addr:010x} ({describe_byte(job, addr)}) at cycle "
                                f"{cycle}; expected none")
    return problems


def allowed_reads(job):
    return tj.allowed_reads(job.desc)


def check_fatal_cleared(case, run):
    """The fatal pair must return to p = 0, n = 1 between the engine reset and the next doorbell."""
    problems = []
    for mark in ("engine_reset", "restart"):
        if mark not in run.marks:
            problems.append(f"mark '{mark}' missing from the log")
    if problems:
        return problems
    if run.fatal_clear_cycle is None:
        return ["fault collector: the fatal pair never returned to p = 0, n = 1 after the engine reset"]
    if not run.marks["engine_reset"] <= run.fatal_clear_cycle <= run.marks["restart"]:
        return [f"fault collector: fatal pair cleared at cycle {run.fatal_clear_cycle}, outside the engine reset "
                f"({run.marks['engine_reset']} to {run.marks['restart']})"]
    return []


def check_landing(case, run):
    """Where the first event fell in the port traces, so that an injection timed by delays shows that
    it met the state the case is about."""
    event = run.events[0][0] if run.events else None
    if event is None:
        return ["no fault-collector event, so where the injection landed cannot be checked"]
    victim = case.jobs[case.safety.victim]
    inputs = tj.allowed_reads(victim.desc)
    outputs = victim.possible or set()
    problems = []
    for landing in case.safety.landing:
        if landing == "fill":
            # A data read issued before the event whose last beat came after it
            issued = {addr for cycle, _, addr, _, _, _ in run.ar if cycle < event and addr - addr % BEAT in inputs}
            open_reads = [addr for cycle, addr in run.read_ends if cycle > event and addr in issued]
            if not open_reads:
                problems.append(f"landing: no data read was outstanding at the event (cycle {event})")
        elif landing == "read_open":
            # A data read issued before the event whose own last beat came after it, not a later
            # read of the same line
            open_reads = [addr for cycle, _, addr, _, _, _ in run.ar
                          if cycle < event and addr - addr % BEAT in inputs
                          and read_end(run, addr, cycle) > event]
            if not open_reads:
                problems.append(f"landing: no data read was outstanding at the event (cycle {event})")
        elif landing == "fill_rerun":
            # A line read before the event and planned again after it: the fill was abandoned part-way
            before = {addr - addr % BEAT for cycle, _, addr, _, _, _ in run.ar
                      if cycle < event and addr - addr % BEAT in inputs}
            again = [addr for cycle, _, addr, _, _, _ in run.ar if cycle > event and addr - addr % BEAT in before]
            if not again:
                problems.append(f"landing: no data line read before the event (cycle {event}) was read again "
                                f"after it, so no fill was abandoned part-way")
        elif landing == "drain":
            written = [cycle for cycle, addr, strb, _, err in run.beats
                       if not err and any(strb >> byte & 1 and addr + byte in outputs for byte in range(BEAT))]
            if not written or written[0] > event:
                problems.append(f"landing: no output beat was written before the event (cycle {event})")
        elif landing == "draining":
            # The victim's output beats on both sides of the event: its first block drained meanwhile
            written = [cycle for cycle, addr, strb, _, err in run.beats
                       if not err and any(strb >> byte & 1 and addr + byte in outputs for byte in range(BEAT))]
            if not written or written[0] > event or written[-1] < event:
                problems.append(f"landing: the victim wrote no output beat before or none after the event "
                                f"(cycle {event}), so no drain was running")
        elif landing == "write_burst":
            # The comparator flip lands with the request, so a burst must be part-sent in that cycle
            if not run.injects:
                problems.append("landing: no injection request was seen, so the burst cannot be checked")
            elif burst_in_flight(run, run.injects[0], run.injects[0]) is None:
                problems.append(f"landing: no write burst of {AXI_MAX_BEATS} beats was part-sent at the "
                                f"injection (cycle {run.injects[0]})")
        else:
            problems.append(f"landing: unknown check '{landing}'")
    return problems


def read_end(run, addr, issued):
    """Cycle of the first last beat of a read of addr after it was issued; an unfinished read never ends."""
    return min((cycle for cycle, end in run.read_ends if end == addr and cycle > issued), default=float("inf"))


def burst_in_flight(run, early, late):
    """Address of the first burst of the largest size with a beat sent before the window and a beat
    sent at or after its end."""
    beats = [(cycle, err) for cycle, _, _, _, err in run.beats]
    position = 0
    for _, _, addr, count, _, _ in run.aw:
        cycles = [cycle for cycle, _ in beats[position : position + count]]
        position += count
        if count == AXI_MAX_BEATS and len(cycles) == count and cycles[0] < early and cycles[-1] >= late:
            return addr
    return None


def check_every_write(case, run):
    """Every output byte of every write beat, not only the last one, carries the model's value."""
    expected = {}
    for job in case.jobs:
        if job.expected is not None and job.role == "exact":
            values, conflicts = rm.write_image(job.expected.writes)
            expected.update({addr: value for addr, value in values.items() if addr not in conflicts})
    wrong = []
    for cycle, addr, strb, data, err in run.beats:
        if err:
            continue
        for byte in range(BEAT):
            if strb >> byte & 1 and addr + byte in expected and data[byte] != expected[addr + byte]:
                wrong.append((cycle, addr + byte))
    if wrong:
        cycle, addr = wrong[0]
        return [f"{len(wrong)} written output bytes differed from the model before being written again, "
                f"first at {addr:010x} in cycle {cycle}"]
    return []


def check_write_once(case, run, outcome):
    twice = sorted(addr for addr, count in run.byte_writes.items() if count > 1)
    if twice:
        owner = next((job for job in case.jobs if twice[0] in (job.possible or ())), None)
        where = describe_byte(owner, twice[0]) if owner else "?"
        outcome.fail(f"{len(twice)} output bytes written more than once, first at {twice[0]:010x} ({where})")


def check_flip(case, job, run, outcome):
    """A flop flip must be caught and recovered bit-exact, or leave the outputs within the bound. A case
    that names its events is held to them, and one that names a landing must show it in the logs."""
    flip = case.safety.flip
    name = run.flips[0] if run.flips else "(no flip made)"
    if not run.flips:
        outcome.fail("the bit flip was never made")
        return
    probe = Outcome()
    values, conflicts = rm.write_image(job.expected.writes)
    differ = [addr for addr, value in values.items() if addr not in conflicts and run.image.get(addr) != value]
    recovered = len(run.events)
    # A tile-sum refetch inside the read DMA is an event without a rollback
    refetches = sum(1 for _, fault_class in run.events if fault_class == rm.FC_REFETCH)
    allowed = set(flip.get("classes", []))
    wrong = [fault_class for _, fault_class in run.events if fault_class not in allowed]
    if wrong:
        outcome.fail(f"miss: {name}: event of class {wrong[0]}, expected one of {sorted(allowed)}")
    if recovered > 1 and "events" not in flip:
        outcome.fail(f"miss: {name}: {recovered} events for one flip")
    if flip.get("live") and not differ and not recovered:
        outcome.fail(f"miss: {name}: no event and no output change, so the flop was not live at that cycle")
    if differ and recovered:
        outcome.fail(f"miss: {name}: recovered, but {len(differ)} output bytes differ from the model "
                     f"(first {describe_byte(job, differ[0])})")
    elif differ and not flip.get("bounded", False):
        outcome.fail(f"miss: {name}: not caught, and {len(differ)} output bytes differ from the model "
                     f"(first {describe_byte(job, differ[0])})")
    elif differ:
        check_accuracy(case, job, run, probe)
        if not probe.passed:
            outcome.fail(f"miss: {name}: not caught, and the outputs moved past the bound: {probe.details[0]}")
        else:
            outcome.details.append(f"{name}: not caught; {len(differ)} output bytes differ, within the bound")
    if "events" in flip:
        case.safety.events = {int(fault_class): span(count) for fault_class, count in flip["events"].items()}
        case.safety.recovered = span(flip.get("recovered", 0))
        case.safety.refetched = span(flip.get("refetched", 0))
    else:
        case.safety.recovered = (recovered - refetches, recovered - refetches)
        case.safety.refetched = (refetches, refetches)
        case.safety.events = {fault_class: (1, 1) for _, fault_class in run.events}
    if "landing" in flip:
        for problem in check_flip_landing(case, run, flip["landing"]):
            outcome.fail(f"landing: {name}: {problem}")
    check_record(case, job, run, outcome, exact=True)


def cmd_fields():
    """Field positions of the slice command, from the shared localparams."""
    text = PARAMS_FILE.read_text()
    return {name: int(value) for name, value in re.findall(r"localparam\s+RZF_CMD_(\w+)\s*=\s*(\d+)\s*;", text)}


def tensor_lines(desc):
    """The 64-byte lines of each input tensor of a job: q, k, v and bias."""
    whole = tj.allowed_reads(desc)
    lines = {}
    for kind in ("q", "k", "v"):
        row = desc.d * (1 if getattr(desc, f"{kind}_e4m3") else 2)
        rows = desc.len_q if kind == "q" else desc.len_k
        heads = desc.kv_heads * desc.group if kind == "q" else desc.kv_heads
        found = set()
        for head in range(heads):
            base = getattr(desc, f"{kind}_base") + head * getattr(desc, f"{kind}_head_stride")
            tj._row_lines(base, row, rows, getattr(desc, f"{kind}_row_stride"), found)
        lines[kind] = found & whole
    lines["bias"] = whole - lines["q"] - lines["k"] - lines["v"]
    return lines


def bursts_at(run, cycle, lines):
    """Read bursts on a set of lines whose request came before a cycle and whose last beat after it:
    (id, address) each."""
    ends = {}
    for end, addr in run.read_ends:
        ends.setdefault(addr, []).append(end)
    found = []
    for issued, burst_id, addr, beats, _, _ in run.ar:
        if issued >= cycle or addr - addr % BEAT not in lines:
            continue
        if any(end > cycle for end in ends.get(addr, [])):
            found.append((burst_id, addr))
    return found


def iface(run, kind, first=None, last=None):
    return [(cycle, fields) for name, cycle, fields in run.iface if name == kind
            and (first is None or cycle >= first) and (last is None or cycle <= last)]


def check_flip_landing(case, run, landing):
    """Whether the flip met the state the case is about, from the interface log and the port trace. A
    transfer logged in cycle F is made with the flipped value that the flip of cycle F holds."""
    flip = run.flip_cycle
    if flip is None:
        return ["no flip cycle in the log"]
    if not run.iface:
        return ["no interface log (+if_log) in the run"]
    element = case.plusargs.get("flip_element", 0)
    desc = case.jobs[case.safety.victim].desc
    fields = cmd_fields()

    def cmd(value, name, width=1):
        return value >> fields[name] & ((1 << width) - 1)

    if landing == "k_operand":
        # The set holds one tile across the flip: slices of that tile on that set come before and after
        opset = element // 16
        before = [fields_ for cycle, fields_ in iface(run, "slc", last=flip - 1)]
        after = [fields_ for cycle, fields_ in iface(run, "slc", first=flip) if cmd(fields_[0], "OPSET_BIT") == opset]
        if not before or cmd(before[-1][0], "OPSET_BIT") != opset:
            return [f"the last slice before cycle {flip} does not use operand set {opset}"]
        key_base = cmd(before[-1][0], "KEYBASE_LSB", 32)
        if not after or cmd(after[0][0], "KEYBASE_LSB", 32) != key_base:
            return [f"no slice of the tile at key {key_base} used operand set {opset} after cycle {flip}"]
        return []
    if landing == "q_operand":
        if not iface(run, "q_rd", flip - Q_FEED_WINDOW, flip - 1):
            return [f"no Q read in the {Q_FEED_WINDOW} cycles before cycle {flip}, so no Q operand was on its way"]
        return []
    if landing == "output_busy":
        if not iface(run, "p", flip - OUT_BUSY_BEFORE, flip):
            return [f"no P row reached the output array in the {OUT_BUSY_BEFORE} cycles before cycle {flip}"]
        if not iface(run, "oa_done", flip, flip + OUT_BUSY_AFTER):
            return [f"no output slice ended in the {OUT_BUSY_AFTER} cycles after cycle {flip}"]
        return []
    if landing == "tile_sum":
        lines = tensor_lines(desc)
        if not bursts_at(run, flip, lines["k"] | lines["v"]):
            return [f"no K or V read burst was part-received at cycle {flip}"]
        if not iface(run, "rd_sum_refetch", flip):
            return [f"no tile-sum refetch after cycle {flip}"]
        return []
    if landing == "k_write":
        # K keys take the slot's words 0 to 127, so pair addresses 0 to 63 (Architecture, Scratchpad ports)
        k_pairs = 64
        written = [fields_ for _, fields_ in iface(run, "dw", flip, flip) if fields_[0] == 1]
        if not any(fields_[2] < k_pairs for fields_ in written):
            return [f"the write register wrote no K pair to a slot in cycle {flip}"]
        return []
    if landing == "bias_write":
        written = [fields_ for _, fields_ in iface(run, "dw", flip, flip) if fields_[0] == 1]
        if not any(128 <= fields_[2] < 192 for fields_ in written):
            return [f"the write register wrote no bias pair to a slot in cycle {flip}"]
        return []
    if landing == "q_read":
        if not iface(run, "q_rd", flip - 1, flip - 1):
            return [f"no Q read was granted in cycle {flip - 1}, so none was in stage 1 at the flip"]
        reports = [fields_ for _, fields_ in iface(run, "spad_err_double", flip, flip + SPAD_REPORT_WINDOW)]
        if not any(fields_[0] == 0 for fields_ in reports):
            return [f"no uncorrectable Q report within {SPAD_REPORT_WINDOW} cycles of the flip"]
        return []
    if landing in ("bank_q_read", "bank_k_read", "bank_v_read", "bank_o_read"):
        # The flipped register is the word register of Q buffer 0 bank 0, K/V slot 0 bank 0 or O bank 0
        # ECC bank 0 (Scratchpad unit page, bank numbers). A word read granted in cycle F - 2 sits
        # there in cycle F and is steered to its port at the end of that cycle.
        port = landing.split("_")[1]
        granted = [fields_ for _, fields_ in iface(run, f"{port}_rd", flip - 2, flip - 2) if fields_[0] == 0]
        if not granted:
            return [f"no {port.upper()} read of buffer 0 was granted in cycle {flip - 2}, so the flipped "
                    "register held no word on its way to the port"]
        return []
    if landing == "bias_burst":
        lines = tensor_lines(desc)
        if not any(burst_id == element for burst_id, _ in bursts_at(run, flip, lines["bias"])):
            return [f"no bias burst on ID {element} was part-received at cycle {flip}"]
        if not iface(run, "rd_par_err", flip):
            return [f"no tracker parity error after cycle {flip}"]
        return []
    return [f"unknown landing check '{landing}'"]


def check_coincidence(case, run):
    """The injected check failure and the victim's first bus error at the ports: cycles from the
    first failing report of the named checksum to the error response, within the case's window."""
    kind = case.safety.coincide["check"]
    low, high = case.safety.coincide["window"]
    fails = [cycle for cycle, name in run.check_fails if name == kind]
    first = first_bus_error(case.jobs[0], run)
    if not fails:
        return [f"coincidence: no failing {kind} check report, so the injection never met the bus error"]
    if first is None:
        return []  # check_bus_error reports the missing error response
    lag = first[0] - fails[0]
    if not low <= lag <= high:
        return [f"coincidence: the {kind} check failed in cycle {fails[0]} and the bus error came in cycle "
                f"{first[0]}, {lag} cycles later, expected {low} to {high}"]
    return []


def check_quiet_after(case, run):
    """No fault-collector event once the victim has ended, so the jobs behind it ran fault-free: after
    the AW of its completion record, or after a script mark where the engine reset abandoned it."""
    where = case.safety.quiet_after
    if where == "record":
        victim = case.jobs[case.safety.victim]
        record_aw = [cycle for cycle, _, addr, _, _, _ in run.aw if addr == victim.expected.completion_addr]
        if not record_aw:
            return [f"quiet after: no AW for the completion record of {victim.name}, so the jobs after it "
                    f"cannot be checked"]
        end, label = record_aw[0], f"the completion record of {victim.name} (AW at cycle {record_aw[0]})"
    else:
        if where not in run.marks:
            return [f"quiet after: mark '{where}' missing from the log"]
        end, label = run.marks[where], f"mark '{where}' (cycle {run.marks[where]})"
    late = [(cycle, fault_class) for cycle, fault_class in run.events if cycle > end]
    if late:
        cycle, fault_class = late[0]
        return [f"fault collector: {len(late)} events after {label}, first of class {fault_class} at cycle "
                f"{cycle}; expected none in the jobs after it"]
    return []


def check_reset_lag(case, run):
    """The engine reset written after the first event falls within the case's window of it, so that it
    meets the recovery that the event started."""
    low, high = case.safety.reset_lag
    if not run.events or not run.engine_resets:
        return ["reset lag: no event or no engine reset in the log, so the reset never met a recovery"]
    first = run.events[0][0]
    resets = [cycle for cycle in run.engine_resets if cycle >= first]
    if not resets:
        return [f"reset lag: no engine reset after the first event (cycle {first})"]
    lag = resets[0] - first
    if not low <= lag <= high:
        return [f"reset lag: the engine reset came {lag} cycles after the first event (cycle {first}), "
                f"expected {low} to {high}"]
    return []


def check_last_error_address(case, run):
    """LAST_ERR_ADDR holds the burst of the victim's first error response, read as two whole words."""
    victim = case.jobs[0]
    reads = {addr: data for addr, data, _, _ in run.reads}
    if LAST_ERR_LO not in reads or LAST_ERR_HI not in reads:
        return ["LAST_ERR_ADDR was not read, so it cannot be checked"]
    first = first_bus_error(victim, run)
    if first is None:
        return []  # check_bus_error reports the missing error response
    want = first[1]
    got = reads[LAST_ERR_LO] | reads[LAST_ERR_HI] << 32
    if got != want:
        return [f"LAST_ERR_ADDR {got:016x}, expected {want:016x}, the burst of the first error response"]
    return []


def check_after_mark(case, run, mark, jobs):
    if mark not in run.marks:
        return [f"mark '{mark}' missing from the log"]
    problems = []
    for job in jobs:
        cycles = run.written_at.get(job.expected.completion_addr, [])
        if any(cycle < run.marks[mark] for cycle in cycles):
            problems.append(f"{job.name} completed while the queue was halted")
    return problems


def check_perf(case, run, outcome):
    job = case.jobs[0]
    desc = job.desc
    busy = run.perf.get(PERF_BUSY)
    macs = run.perf.get(PERF_MACS)
    if busy is None or macs is None:
        outcome.fail("performance counters missing from the log")
        return
    completions = [cycle for cycle, _, addr, _ in run.b if addr == job.expected.completion_addr]
    if not run.doorbells or not completions:
        outcome.fail("doorbell or completion missing, so the cycle count cannot be measured")
        return
    span = completions[0] - run.doorbells[-1]
    useful = 2 * desc.kv_heads * desc.group * desc.len_q * desc.len_k * desc.d
    counter_share = macs * 1024 / (MULTIPLIERS * busy) if busy else 0.0
    cycle_share = useful / (MULTIPLIERS * span) if span > 0 else 0.0
    target = case.perf["target"]
    outcome.breakdown = [line[len("TB PROBE "):] for line in run.lines if line.startswith("TB PROBE ")]
    if not outcome.breakdown:
        outcome.fail("cycle accounting missing from the log")
    outcome.perf_text = (f"{case.perf['kind']}: counters {100 * counter_share:.1f}%, cycles {100 * cycle_share:.1f}% "
                         f"(target {100 * target:.0f}%, {span} cycles, busy {busy})")
    if counter_share < target:
        outcome.fail(f"throughput from PERF_MACS/PERF_BUSY {100 * counter_share:.1f}% is below {100 * target:.0f}%")
    if cycle_share < target:
        outcome.fail(f"throughput from doorbell to completion {100 * cycle_share:.1f}% is below {100 * target:.0f}%")


def check_case(case, paths, code):
    outcome = Outcome()
    try:
        run = parse_run(paths, code)
    except (ValueError, IndexError) as error:
        outcome.fail(f"could not parse the run: {error}")
        return outcome
    outcome.cycles = run.cycles
    if code is None:
        outcome.fail(f"simulation timed out, see {paths['log']}")
    elif code != 0:
        outcome.fail(f"simulation exited {code}, see {paths['log']}")
    if run.result is None:
        outcome.fail(f"no TB RESULT line, see {paths['log']}")
    elif "PASS" not in run.result:
        outcome.fail(run.result)
    for line in run.errors[:6]:
        outcome.details.append(line)
        outcome.passed = False

    for job in case.jobs:
        if job.expected is None:
            continue
        role = job.role
        if job.expected_error is not None:
            check_bus_error(case, job, run, outcome)
        elif role == "abandoned":
            check_abandoned(job, run, outcome)
        elif role == "status_error":
            check_record(case, job, run, outcome, exact=False)
        elif role == "untouched":
            pass
        elif case.safety.flip and job is case.jobs[case.safety.victim]:
            check_flip(case, job, run, outcome)
        else:
            check_exact(case, job, run, outcome)
            check_accuracy(case, job, run, outcome)
    check_safety(case, run, outcome)
    if case.write_once:
        check_write_once(case, run, outcome)
    if case.jobs:
        check_writes(case, run, outcome)
        check_reads(case, run, outcome)
    elif run.image:
        outcome.fail(f"{len(run.image)} bytes written by a case without jobs")
    for check in [check_after_record, check_fatal_quiet, check_engine_reset] + case.checks:
        for problem in check(case, run):
            outcome.fail(problem)
    if case.perf:
        check_perf(case, run, outcome)
    return outcome
