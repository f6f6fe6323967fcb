#!/usr/bin/env python3
"""Register map of the B1C baseband.

Writes the C header (sw/include/kg_b1c_regs.h), the register tables at the end of
doc/spec/registers.rst and the testbench register model (dv/unit/regfile/kg_regmap_tb.svh).
Run from the repository root: python3 sw/include/kg_b1c_regs_gen.py
"""

import pathlib
import sys

# Access kinds
RO, RW, W1C, WO = "RO", "RW", "W1C", "WO"

IRQ_NAMES = [
    "SAMPLE_ERROR", "REALIGN", "CODEGEN_READY", "LATE_UPDATE", "MEAS_EPOCH", "RING_MEAS",
    "RING_TRACK", "RING_RAW", "DMA_ERROR", "DROP", "LOSS_OF_LOCK", "CMD_ERROR", "TIME_MARK", "ACQ_DONE",
    "JOB_REFUSED", "SEC_SYNC", "MGR_EVENT", "PPS", "NOTCH",
]

EVENT_NAMES = [("RESULT", 0), ("STARTED", 1), ("LOST", 2), ("RELEASED", 3), ("NO_CHANNEL", 4), ("NOTCH", 5)]

# Flag byte of record word 0, bits 31:24
FLAG_NAMES = ["POLARITY", "PLL_LOCK", "FLL_LOCK", "CODE_LOCK", "SEC_SYNC", "DISCARDED", "EPOCH", "SYMBOL"]

# Notch defaults that differ between builds, as expressions of the build parameters
NOTCH_SETTLE_RESET = "3 * SAMPLE_RATE_HZ"
NOTCH_LEVEL_RESET = "REAL_IF_INPUT ? 15 : 49"
NOTCH_OFF_RESET = "REAL_IF_INPUT ? 24576 : 16384"
NOTCH_Z_RESET = "REAL_IF_INPUT ? 8192 : 0"

# Handoff loop gains after reset, survey and lite
HANDOFF_GAINS = {"pll_k1": (3211, 8027), "pll_k2": (4802, 12006), "pll_k3": (7123, 17808), "fll_k1": (5600, 14001),
                 "dll_k1": (1469, 3673)}
HANDOFF_RESET = {name: "REAL_IF_INPUT ? %d : %d" % (lite, survey) for name, (survey, lite) in HANDOFF_GAINS.items()}


class Field:
    def __init__(self, name, msb, lsb, src=None, reset="0", desc=""):
        self.name, self.msb, self.lsb, self.src, self.reset, self.desc = name, msb, lsb, src, reset, desc

    @property
    def width(self):
        return self.msb - self.lsb + 1

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


class Reg:
    def __init__(self, name, offset, access, fields, desc, latch=None, latched=False):
        self.name, self.offset, self.access, self.fields, self.desc = name, offset, access, fields, desc
        self.latch = latch      # name of the HI register this LO read latches
        self.latched = latched  # HI half returned from the latch


class Block:
    """A group of registers, optionally repeated with a stride."""

    def __init__(self, title, base, regs, count=1, stride=0, index="", present="1", absent_note=""):
        self.title, self.base, self.regs = title, base, regs
        self.count, self.stride, self.index = count, stride, index
        self.present, self.absent_note = present, absent_note


def f(name, msb, lsb, src=None, reset="0", desc=""):
    return Field(name, msb, lsb, src, reset, desc)


GLOBAL = Block("Identity and global control", 0x0000, [
    Reg("BLOCK_MAGIC", 0x000, RO, [f("MAGIC", 31, 0, "BLOCK_MAGIC", "32'h4B47B1C0")],
        "Block identifier 0x4B47B1C0"),
    Reg("BLOCK_VERSION", 0x004, RO, [f("VERSION", 15, 0, "BLOCK_VERSION", "16'h0100")],
        "Block version, major in bits 15:8"),
    Reg("BUILD_ID", 0x008, RO, [
        f("ID", 7, 0, "BUILD_ID", "BUILD_ID", "0 survey, 1 lite, 2 reduced survey"),
        f("ANTENNAS", 11, 8, "NUM_ANTENNAS", "NUM_ANTENNAS"),
        f("CHANNELS", 23, 16, "NUM_CHANNELS", "NUM_CHANNELS"),
        f("CYCLES_PER_SAMPLE", 31, 24, "CYCLES_PER_SAMPLE", "CYCLES_PER_SAMPLE"),
    ], "Build identity and sizes"),
    Reg("BUILD_CONFIG", 0x00C, RO, [
        f("SAMPLES_PER_CHIP", 7, 0, "SAMPLES_PER_CHIP", "SAMPLES_PER_CHIP"),
        f("LANES", 11, 8, "NUM_LANES", "NUM_LANES"),
        f("DECIMATION", 15, 12, "DECIMATION", "DECIMATION"),
        f("FULL_QMBOC", 16, 16, "FULL_QMBOC", "FULL_QMBOC"),
        f("REAL_IF", 17, 17, "REAL_IF_INPUT", "REAL_IF_INPUT"),
        f("TIMING_PORTS", 18, 18, "HAS_TIMING_PORTS", "HAS_TIMING_PORTS"),
    ], "Build options"),
    Reg("BUILD_SIZES", 0x010, RO, [
        f("HYPOTHESES", 15, 0, "NUM_HYPOTHESES", "NUM_HYPOTHESES"),
        f("SAMPLE_RATE_KHZ", 31, 16, "SAMPLE_RATE_HZ / 1000", "SAMPLE_RATE_HZ / 1000"),
    ], "Search array size and sample rate"),
    Reg("STATUS", 0x014, RO, [
        f("CODEGEN_READY", 0, 0, "csr.codegen_ready", desc="Legendre stores filled"),
        f("TIME_RUNNING", 1, 1, "csr.time_status.running", desc="Sample slots are running"),
    ], "Global status"),
    Reg("SAMPLE_LO", 0x018, RO, [f("SAMPLE", 31, 0, "csr.time_status.sample_n[31:0]")],
        "Receiver sample counter bits 31:0. Reading it latches bits 47:32 into SAMPLE_HI", latch="SAMPLE_HI"),
    Reg("SAMPLE_HI", 0x01C, RO, [f("SAMPLE", 15, 0, "csr.time_status.sample_n[47:32]")],
        "Sample counter bits 47:32 as latched by the last SAMPLE_LO read", latched=True),
    Reg("IRQ_STATUS", 0x020, W1C, [f(n, i, i, desc="") for i, n in enumerate(IRQ_NAMES)],
        "Interrupt status, set by events, cleared by writing one"),
    Reg("IRQ_ENABLE", 0x024, RW, [f(n, i, i) for i, n in enumerate(IRQ_NAMES)],
        "Interrupt enable, same bit layout as IRQ_STATUS"),
    Reg("CMD_COMMIT", 0x028, WO, [
        f("CHANNEL", 5, 0, desc="Channel whose bank is sent"),
        f("OP", 10, 8, desc="Command code (NOP 0, START 1, STOP 2, RELEASE 3, MOVE 4, LOOP 5)"),
        f("RATES", 11, 11, desc="With LOOP, send the bank's rates instead of its loop settings"),
    ], "Sends the channel's shadow bank as one command. Reads zero"),
    Reg("CMD_STATUS", 0x02C, W1C, [
        f("BUSY", 0, 0, desc="A commit is being read out or waits for the manager (read-only)"),
        f("REFUSED", 1, 1, desc="A commit arrived while busy and was dropped (write one to clear)"),
    ], "Commit status"),
])

FE = Block("Front end, one block per antenna", 0x0100, [
    Reg("FE_CTRL", 0x00, RW, [
        f("DC_ENABLE", 0, 0, "csr.fe_cfg[{i}].dc_enable"),
        f("DC_SHIFT", 7, 4, "csr.fe_cfg[{i}].dc_shift"),
        f("BLANK_ENABLE", 8, 8, "csr.fe_cfg[{i}].blank_enable"),
        f("AGC_ENABLE", 9, 9, "csr.fe_cfg[{i}].agc_enable"),
        f("GAIN_OVERRIDE", 16, 16, "csr.fe_cfg[{i}].gain_override"),
        f("GAIN_VALUE", 29, 24, "csr.fe_cfg[{i}].gain_value"),
    ], "Front-end enables and gain override"),
    Reg("FE_BLANK", 0x04, RW, [f("THRESHOLD", 5, 0, "csr.fe_cfg[{i}].blank_threshold")],
        "Pulse-blanking magnitude threshold"),
    Reg("FE_AGC", 0x08, RW, [
        f("WINDOW_LOG2", 4, 0, "csr.fe_cfg[{i}].agc_window_log2"),
        f("LEVEL", 13, 8, "csr.fe_cfg[{i}].agc_level"),
        f("TARGET", 31, 16, "csr.fe_cfg[{i}].agc_target"),
    ], "AGC statistics window, magnitude level and occupancy target"),
    Reg("FE_OVERFLOW", 0x0C, RO, [f("COUNT", 15, 0, "csr.fe_status[{i}].overflow_count")], "FIFO overflow count"),
    Reg("FE_UNDERRUN", 0x10, RO, [f("COUNT", 15, 0, "csr.fe_status[{i}].underrun_count")], "FIFO underrun count"),
    Reg("FE_REALIGN", 0x14, RO, [f("COUNT", 15, 0, "csr.fe_status[{i}].realign_count")], "Realignment count"),
    Reg("FE_BLANK_COUNT", 0x18, RO, [f("COUNT", 31, 0, "csr.fe_status[{i}].blank_count")], "Blanked samples"),
    Reg("FE_AGC_HIGH", 0x1C, RO, [f("COUNT", 31, 0, "csr.fe_status[{i}].agc_high_count")],
        "Samples over the AGC level in the last window"),
    Reg("FE_GAIN", 0x20, RO, [
        f("GAIN", 5, 0, "csr.fe_status[{i}].gain", "32"),
        f("PAIRED", 8, 8, "csr.fe_status[{i}].paired"),
    ], "Gain output and pairing state"),
    Reg("FE_DC", 0x24, RO, [
        f("I", 15, 0, "csr.fe_status[{i}].dc_i"),
        f("Q", 31, 16, "csr.fe_status[{i}].dc_q"),
    ], "DC estimates"),
], count=2, stride=0x40, index="a", present="a < NUM_ANTENNAS",
    absent_note="Antenna 1 reads zero and ignores writes in a one-antenna build.")

def notch_unit_regs(u, offset):
    cfg = "csr.notch_cfg[{i}].unit[%d]" % u
    status = "csr.notch_status[{i}].unit[%d]" % u
    name = "NOTCH_U%d_" % u
    return [
        Reg(name + "CTRL", offset, RW, [
            f("MODE", 1, 0, cfg + ".mode", desc="Off 0, auto 1, forced 2, fixed 3"),
            f("A", 7, 4, cfg + ".a", "6", "Pole contraction, 3 to 8 in effect"),
            f("STEP_SHIFT", 11, 8, cfg + ".step_shift", "10", "Step shift, at least A in effect"),
            f("HOLD", 31, 16, cfg + ".hold", "2048", "Samples of an engage or disengage run"),
        ], "Mode, pole contraction, step and hold of unit %d" % u),
        Reg(name + "THRESHOLDS", offset + 0x04, RW, [
            f("ON", 15, 0, cfg + ".on_threshold", "32768", "Engage above, 2^-16"),
            f("OFF", 31, 16, cfg + ".off_threshold", NOTCH_OFF_RESET, "Disengage below, 2^-16"),
        ], "Engage and disengage thresholds of unit %d" % u),
        Reg(name + "FIXED_Z", offset + 0x08, RW, [
            f("I", 15, 0, cfg + ".fixed_z.i", desc="Zero in fixed mode, signed, 2^-14"),
            f("Q", 31, 16, cfg + ".fixed_z.q"),
        ], "Zero of unit %d in fixed mode" % u),
        Reg(name + "STATUS", offset + 0x0C, RO, [
            f("NOTCHING", 0, 0, status + ".notching", desc="The unit notches the current sample"),
            f("XF_LIMIT", 1, 1, status + ".xf_limit", desc="The AR state was clipped since reset"),
            f("ENGAGE_COUNT", 31, 16, status + ".engage_count", desc="Starts of notching, saturating"),
        ], "State of unit %d" % u),
        Reg(name + "CLIP", offset + 0x10, RO, [
            f("CLIP_COUNT", 15, 0, status + ".clip_count", desc="Samples with the output saturated while notching"),
        ], "Output clips of unit %d" % u),
        Reg(name + "Z", offset + 0x14, RO, [
            f("I", 15, 0, status + ".z.i", NOTCH_Z_RESET, "Zero operand of the first section, signed, 2^-14"),
            f("Q", 31, 16, status + ".z.q"),
        ], "Zero of unit %d" % u),
    ]


NOTCH = Block("Adaptive notch, one block per antenna", 0x0180, [
    Reg("NOTCH_SETTLE", 0x00, RW, [
        f("SETTLE", 31, 0, "csr.notch_cfg[{i}].settle", NOTCH_SETTLE_RESET,
          "Samples that the flag stays set after the last notched sample"),
    ], "Notch flag hold"),
    Reg("NOTCH_GAIN_CTRL", 0x04, RW, [
        f("LEVEL", 7, 0, "csr.notch_cfg[{i}].level", NOTCH_LEVEL_RESET, "Output power, 1/8 octave"),
        f("GAIN_OVERRIDE", 8, 8, "csr.notch_cfg[{i}].gain_override", desc="Use GAIN_VALUE"),
        f("GAIN_VALUE", 23, 16, "csr.notch_cfg[{i}].gain_value", "64", "Host gain code, 64 is a gain of one"),
    ], "Requantizer level and gain override"),
    Reg("NOTCH_STATUS", 0x08, RO, [
        f("FLAG", 0, 0, "csr.notch_status[{i}].flag", desc="Notch flag of the current slot"),
        f("GAIN", 15, 8, "csr.notch_status[{i}].gain", desc="Gain code of the last sample"),
        f("CLIP_COUNT", 31, 16, "csr.notch_status[{i}].clip_count", desc="Samples clipped by the requantizer"),
    ], "Notch flag, gain and requantizer clips"),
] + notch_unit_regs(0, 0x10) + notch_unit_regs(1, 0x28), count=2, stride=0x40, index="a",
    present="a < NUM_ANTENNAS", absent_note="Antenna 1 reads zero and ignores writes in a one-antenna build.")

LANES = Block("Correlator lanes", 0x0200, [
    Reg("LANE_COUNTS", 0x00, RO, [
        f("LATE", 15, 0, "csr.lane_status[{i}].late_count"),
        f("STALE", 31, 16, "csr.lane_status[{i}].stale_count"),
    ], "Late-update and stale-generation counts"),
], count=6, stride=0x4, index="l", present="l < NUM_LANES",
    absent_note="Lanes at and above the build's lane count read zero.")

LOOP = Block("Loop engine", 0x0240, [
    Reg("LOOP_APPLY_DELAY", 0x00, RW, [
        f("DELAY", 15, 0, "csr.loop_cfg.apply_delay", "DEFAULT_APPLY_DELAY",
          "Samples from a dump to its update (240 survey, 96 lite after reset)")],
        "Update apply delay D"),
    Reg("LOOP_ITEM_COUNT", 0x04, RO, [f("COUNT", 31, 0, "csr.loop_status.item_count")], "Items processed"),
    Reg("LOOP_LATENCY", 0x08, RO, [f("MAX", 15, 0, "csr.loop_status.max_latency")], "Worst item latency"),
    Reg("LOOP_COUNTS", 0x0C, RO, [
        f("LOSS", 15, 0, "csr.loop_status.loss_count"),
        f("DISCARD", 31, 16, "csr.loop_status.discard_count"),
    ], "Loss-of-lock and discarded-item counts"),
    Reg("LOOP_SYNC_CTRL", 0x10, RW, [
        f("ENABLE", 0, 0, "csr.loop_cfg.sync_enable"),
        f("SIGNS", 15, 8, "csr.loop_cfg.sync_signs", desc="Signs N per search, 1 to 128"),
        f("THRESHOLD", 23, 16, "csr.loop_cfg.sync_threshold", desc="Lowest best score that is accepted"),
        f("MARGIN", 31, 24, "csr.loop_cfg.sync_margin", desc="Least lead of the best score over the runner-up"),
    ], "Secondary-code synchronizer settings"),
    Reg("LOOP_SYNC_COUNTS", 0x14, RO, [
        f("FOUND", 15, 0, "csr.loop_status.sync_found_count"),
        f("FAILED", 31, 16, "csr.loop_status.sync_failed_count"),
    ], "Synchronizer searches that found and failed"),
    Reg("LOOP_SYNC_STALE", 0x18, RO, [f("COUNT", 15, 0, "csr.loop_status.sync_stale_count")],
        "Synchronizer results dropped for a stale generation"),
    Reg("LOOP_SYNC_LAST", 0x1C, RO, [
        f("CHANNEL", 5, 0, "csr.loop_status.sync_last.channel"),
        f("FOUND", 6, 6, "csr.loop_status.sync_last.found"),
        f("POLARITY", 7, 7, "csr.loop_status.sync_last.polarity"),
        f("GEN", 15, 8, "csr.loop_status.sync_last.gen"),
        f("OFFSET", 26, 16, "csr.loop_status.sync_last.offset"),
    ], "Last synchronizer result"),
    Reg("LOOP_SYNC_SCORES", 0x20, RO, [
        f("BEST", 7, 0, "csr.loop_status.sync_last.best_score"),
        f("SECOND", 15, 8, "csr.loop_status.sync_last.second_score"),
    ], "Scores of the last synchronizer result"),
    Reg("LOOP_PULLIN", 0x24, RW, [
        f("DUMPS", 7, 0, "csr.loop_cfg.pullin.dumps", "45", "Pull-in dumps with the PLL and FLL widened"),
        f("PLL_SHIFT", 9, 8, "csr.loop_cfg.pullin.shift", "1",
          "PLL gains times 2^w, 4^w and 8^w and FLL gains times 2^w and 4^w (3 acts as 2)"),
        f("DLL_SHIFT", 12, 10, "csr.loop_cfg.pullin.dll_shift", "3", "DLL gain times 2^v in pull-in"),
        f("SLL_SHIFT", 14, 13, "csr.loop_cfg.pullin.sll_shift", "3", "SLL gain times 2^u in pull-in"),
    ], "Pull-in schedule of the loops"),
])

MGR = Block("Channel manager", 0x0280, [
    Reg("MGR_ACTIVE_LO", 0x00, RO, [f("CHANNELS", 31, 0, "csr.mgr_status.active[31:0]")], "Active channels 31:0"),
    Reg("MGR_ACTIVE_HI", 0x04, RO, [f("CHANNELS", 15, 0, "csr.mgr_status.active[47:32]")], "Active channels 47:32"),
    Reg("MGR_REACQ_LO", 0x08, RO, [f("CHANNELS", 31, 0, "csr.mgr_status.reacq_pending[31:0]")],
        "Reacquisition pending, channels 31:0"),
    Reg("MGR_REACQ_HI", 0x0C, RO, [f("CHANNELS", 15, 0, "csr.mgr_status.reacq_pending[47:32]")],
        "Reacquisition pending, channels 47:32"),
    Reg("MGR_STATUS", 0x10, RO, [
        f("ERROR_COUNT", 15, 0, "csr.mgr_status.cmd_error_count"),
        f("BUSY", 16, 16, "csr.mgr_status.cmd_busy"),
    ], "Refused commands and busy flag"),
    Reg("MGR_JOBS", 0x14, RO, [
        f("LEVEL", 3, 0, "csr.mgr_status.job_level", desc="Jobs waiting in the queue, 0 to 8"),
        f("REFUSED_COUNT", 31, 16, "csr.mgr_status.job_refused_count", desc="Pushes refused by a full queue"),
    ], "Job queue level and refusals"),
    Reg("MGR_EVENTS", 0x18, RO, [
        f("DROP_COUNT", 15, 0, "csr.mgr_status.event_drop_count",
          desc="Events dropped, notch events dropped in the front end included"),
        f("VALID", 16, 16, "csr.mgr_status.event_valid", desc="The event window holds an event"),
    ], "Event queue drops and state"),
    Reg("HANDOFF_SETUP", 0x20, RW, [
        f("CODE_SPACING", 7, 0, "csr.handoff_cfg.code_spacing"),
        f("SUBC_SPACING", 15, 8, "csr.handoff_cfg.subc_spacing"),
    ], "Tap spacings of a handed-off channel"),
    Reg("HANDOFF_LOOP_CFG0", 0x24, RW, [
        f("PLL_K1", 15, 0, "csr.handoff_cfg.loop_cfg.pll_k1", HANDOFF_RESET["pll_k1"]),
        f("PLL_K2", 31, 16, "csr.handoff_cfg.loop_cfg.pll_k2", HANDOFF_RESET["pll_k2"]),
    ], "PLL gains of a handed-off channel"),
    Reg("HANDOFF_LOOP_CFG1", 0x28, RW, [
        f("PLL_K3", 15, 0, "csr.handoff_cfg.loop_cfg.pll_k3", HANDOFF_RESET["pll_k3"]),
        f("FLL_K1", 31, 16, "csr.handoff_cfg.loop_cfg.fll_k1", HANDOFF_RESET["fll_k1"]),
    ], "PLL and FLL gains of a handed-off channel"),
    Reg("HANDOFF_LOOP_CFG2", 0x2C, RW, [
        f("FLL_K2", 15, 0, "csr.handoff_cfg.loop_cfg.fll_k2"),
        f("DLL_K1", 31, 16, "csr.handoff_cfg.loop_cfg.dll_k1", HANDOFF_RESET["dll_k1"]),
    ], "FLL and DLL gains of a handed-off channel"),
    Reg("HANDOFF_LOOP_CFG3", 0x30, RW, [f("SLL_K1", 15, 0, "csr.handoff_cfg.loop_cfg.sll_k1", "10485")],
        "SLL gain of a handed-off channel"),
    Reg("HANDOFF_LOCK_CFG", 0x34, RW, [
        f("COHERENT_EPOCHS", 3, 0, "csr.handoff_cfg.loop_cfg.coherent_epochs", "1"),
        f("LOCK_COUNT", 11, 4, "csr.handoff_cfg.loop_cfg.lock_count", "10"),
        f("REACQUIRE", 12, 12, "csr.handoff_cfg.loop_cfg.reacquire"),
        f("STREAM_MODE", 13, 13, "csr.handoff_cfg.loop_cfg.stream_mode"),
        f("CN0_LOCK_MIN", 31, 16, "csr.handoff_cfg.loop_cfg.cn0_lock_min", "7680"),
    ], "Integration, lock detection and reacquisition of a handed-off channel"),
    Reg("REACQ_SEARCH", 0x38, RW, [
        f("COARSE_BINS", 3, 0, "csr.reacq_cfg.coarse_bins"),
        f("NONCOH_COUNT", 6, 4, "csr.reacq_cfg.noncoh_count"),
        f("POWER_SHIFT", 12, 8, "csr.reacq_cfg.power_shift"),
        f("RETRIES", 19, 16, "csr.reacq_cfg.retries"),
    ], "Coarse bins, snapshots, power shift and retries of a reacquisition search"),
    Reg("REACQ_THRESHOLDS", 0x3C, RW, [
        f("T1", 15, 0, "csr.reacq_cfg.t1", desc="Peak over noise mean, unsigned 8.8"),
        f("T2", 31, 16, "csr.reacq_cfg.t2", desc="Peak over runner-up, unsigned 8.8"),
    ], "Ratio-test thresholds of a reacquisition search"),
])

MEAS = Block("Measurement epochs", 0x0300, [
    Reg("MEAS_CTRL", 0x00, RW, [f("ENABLE", 0, 0, "csr.meas_cfg.enable")], "Epoch scheduler enable"),
    Reg("MEAS_START_LO", 0x04, RW, [f("SAMPLE", 31, 0, "csr.meas_cfg.start_sample[31:0]")], "First epoch 31:0"),
    Reg("MEAS_START_HI", 0x08, RW, [f("SAMPLE", 15, 0, "csr.meas_cfg.start_sample[47:32]")], "First epoch 47:32"),
    Reg("MEAS_PERIOD", 0x0C, RW, [f("SAMPLES", 31, 0, "csr.meas_cfg.period")], "Epoch period in samples"),
    Reg("MEAS_EPOCH_COUNT", 0x10, RO, [f("COUNT", 31, 0, "csr.meas_status.epoch_count")], "Epochs taken"),
    Reg("MEAS_LAST_LO", 0x14, RO, [f("SAMPLE", 31, 0, "csr.meas_status.last_epoch[31:0]")],
        "Last epoch sample 31:0. Reading it latches bits 47:32 into MEAS_LAST_HI", latch="MEAS_LAST_HI"),
    Reg("MEAS_LAST_HI", 0x18, RO, [f("SAMPLE", 15, 0, "csr.meas_status.last_epoch[47:32]")],
        "Last epoch sample 47:32 as latched", latched=True),
    Reg("MEAS_MISSED", 0x1C, RO, [f("COUNT", 15, 0, "csr.meas_status.missed_count")], "Missed epochs"),
])

RING = Block("DMA rings (0 measurements, 1 tracking, 2 raw)", 0x0400, [
    Reg("RING_CTRL", 0x00, RW, [
        f("ENABLE", 0, 0, "csr.ring_cfg[{i}].enable"),
        f("WRITEBACK_ENABLE", 1, 1, "csr.ring_cfg[{i}].writeback_enable"),
    ], "Ring enable and write-index write-back enable"),
    Reg("RING_BASE_LO", 0x04, RW, [f("ADDR", 31, 0, "csr.ring_cfg[{i}].base[31:0]")], "Ring base 31:0"),
    Reg("RING_BASE_HI", 0x08, RW, [f("ADDR", 7, 0, "csr.ring_cfg[{i}].base[39:32]")], "Ring base 39:32"),
    Reg("RING_SIZE", 0x0C, RW, [f("ENTRIES", 15, 0, "csr.ring_cfg[{i}].size")], "Ring size in entries"),
    Reg("RING_READ_INDEX", 0x10, RW, [f("INDEX", 15, 0, "csr.ring_cfg[{i}].read_index")], "Host read index"),
    Reg("RING_WB_ADDR_LO", 0x14, RW, [f("ADDR", 31, 0, "csr.ring_cfg[{i}].writeback_addr[31:0]")],
        "Write-back address 31:0"),
    Reg("RING_WB_ADDR_HI", 0x18, RW, [f("ADDR", 7, 0, "csr.ring_cfg[{i}].writeback_addr[39:32]")],
        "Write-back address 39:32"),
    Reg("RING_WRITE_INDEX", 0x1C, RO, [f("INDEX", 15, 0, "csr.ring_status[{i}].write_index")],
        "Hardware write index"),
    Reg("RING_STATUS", 0x20, RO, [
        f("DROP_COUNT", 15, 0, "csr.ring_status[{i}].drop_count"),
        f("HALTED", 16, 16, "csr.ring_status[{i}].halted"),
        f("ERROR_RESP", 18, 17, "csr.ring_status[{i}].error_resp"),
        f("DROPPED", 19, 19, "csr.ring_status[{i}].dropped"),
    ], "Drops, halt and error response"),
], count=3, stride=0x40, index="r")

RAW = Block("Raw capture", 0x0500, [
    Reg("RAW_CTRL", 0x00, RW, [
        f("ARM", 0, 0, "csr.raw_cfg.arm"),
        f("ANTENNA", 1, 1, "csr.raw_cfg.antenna"),
        f("SOURCE", 2, 2, "csr.raw_cfg.source", desc="0 FIFO output, 1 decimated"),
        f("CONTINUOUS", 3, 3, "csr.raw_cfg.continuous"),
    ], "Raw capture control"),
    Reg("RAW_START_LO", 0x04, RW, [f("SAMPLE", 31, 0, "csr.raw_cfg.start_sample[31:0]")], "Start sample 31:0"),
    Reg("RAW_START_HI", 0x08, RW, [f("SAMPLE", 15, 0, "csr.raw_cfg.start_sample[47:32]")], "Start sample 47:32"),
    Reg("RAW_LENGTH", 0x0C, RW, [f("BLOCKS", 31, 0, "csr.raw_cfg.length_blocks")], "Capture length in blocks"),
    Reg("RAW_STATUS", 0x10, RO, [f("BUSY", 0, 0, "csr.raw_status.busy")], "Capture running"),
    Reg("RAW_BLOCKS", 0x14, RO, [f("COUNT", 31, 0, "csr.raw_status.blocks_done")], "Blocks written"),
])

TIMING = Block("1PPS and time mark", 0x0580, [
    Reg("PPS_CTRL", 0x00, RW, [
        f("ENABLE", 0, 0, "csr.pps_cfg.enable"),
        f("POLARITY", 1, 1, "csr.pps_cfg.polarity", desc="One gives an active-low pulse"),
        f("CYCLE", 12, 8, "csr.pps_cfg.cycle", desc="Core cycle of the slot at which the pulse rises"),
        f("WIDTH", 31, 16, "csr.pps_cfg.width", desc="Pulse width in core cycles"),
    ], "1PPS enable, sub-sample cycle and width"),
    Reg("PPS_FIRST_LO", 0x04, RW, [f("SAMPLE", 31, 0, "csr.pps_cfg.first_sample[31:0]")], "First pulse 31:0"),
    Reg("PPS_FIRST_HI", 0x08, RW, [f("SAMPLE", 15, 0, "csr.pps_cfg.first_sample[47:32]")], "First pulse 47:32"),
    Reg("PPS_PERIOD", 0x0C, RW, [f("SAMPLES", 31, 0, "csr.pps_cfg.period")], "Pulse period in samples"),
    Reg("TMARK_SAMPLE_LO", 0x10, RO, [f("SAMPLE", 31, 0, "csr.time_mark_status.sample_n[31:0]")],
        "Time-mark sample 31:0. Reading it latches bits 47:32 into TMARK_SAMPLE_HI", latch="TMARK_SAMPLE_HI"),
    Reg("TMARK_SAMPLE_HI", 0x14, RO, [f("SAMPLE", 15, 0, "csr.time_mark_status.sample_n[47:32]")],
        "Time-mark sample 47:32 as latched", latched=True),
    Reg("TMARK_STATUS", 0x18, RO, [
        f("CYCLE", 4, 0, "csr.time_mark_status.cycle"),
        f("PENDING", 8, 8, "csr.time_mark_status.pending", desc="A mark waits for TMARK_ACK"),
        f("OVERRUN", 9, 9, "csr.time_mark_status.overrun", desc="A second mark came before TMARK_ACK"),
        f("COUNT", 31, 16, "csr.time_mark_status.count"),
    ], "Time-mark slot cycle, state and count"),
    Reg("PPS_CORRECTION", 0x1C, RW, [
        f("CYCLES", 15, 0, "csr.pps_cfg.correction", desc="Signed core cycles added to each second"),
    ], "Period correction per second"),
    Reg("PPS_STEER", 0x20, WO, [f("STEER", 0, 0, desc="Write one to take the 1PPS settings at the next second")],
        "Steering strobe. Reads zero"),
    Reg("TMARK_ACK", 0x24, WO, [f("ACK", 0, 0, desc="Write one to clear PENDING and OVERRUN")],
        "Time-mark acknowledge. Reads zero"),
    Reg("PPS_COUNT", 0x28, RO, [f("COUNT", 31, 0, "csr.pps_status.pps_count")], "Pulses given"),
    Reg("PPS_LAST_LO", 0x2C, RO, [f("SAMPLE", 31, 0, "csr.pps_status.pps_last_sample[31:0]")],
        "Last pulse sample 31:0. Reading it latches bits 47:32 into PPS_LAST_HI", latch="PPS_LAST_HI"),
    Reg("PPS_LAST_HI", 0x30, RO, [f("SAMPLE", 15, 0, "csr.pps_status.pps_last_sample[47:32]")],
        "Last pulse sample 47:32 as latched", latched=True),
    Reg("PPS_LAST_CYCLE", 0x34, RO, [f("CYCLE", 4, 0, "csr.pps_status.pps_last_cycle")],
        "Core cycle of the slot at which the last pulse rose"),
], present="HAS_TIMING_PORTS",
    absent_note="In a build without timing ports (survey) these registers read zero and ignore writes.")

ACQ = Block("Acquisition engine", 0x0600, [
    Reg("ACQ_CTRL", 0x00, RW, [f("ENABLE", 0, 0, "csr.acq_cfg.enable")], "Search engine enable"),
    Reg("ACQ_CLEAR", 0x04, WO, [f("COUNTERS", 0, 0, desc="Write one to clear the acquisition counters")],
        "Counter clear strobe. Reads zero"),
    Reg("ACQ_STATUS", 0x08, RO, [
        f("BUSY", 0, 0, "csr.acq_status.busy", desc="A search pass is running"),
        f("JOB_ACTIVE", 1, 1, "csr.acq_status.job_active", desc="A job is accepted and not finished"),
        f("BANK_FROZEN", 3, 2, "csr.acq_status.bank_frozen", desc="Snapshot banks held for searching"),
        f("CAPTURE_ANTENNA", 4, 4, "csr.acq_status.capture_antenna", desc="Antenna of the capturing bank"),
    ], "Acquisition state"),
    Reg("ACQ_ACCUM_CYCLES", 0x0C, RO, [f("COUNT", 31, 0, "csr.acq_status.accum_cycles")],
        "Cycles in which the array accumulated a sample"),
    Reg("ACQ_ACTIVE_CYCLES", 0x10, RO, [f("COUNT", 31, 0, "csr.acq_status.active_cycles")],
        "Cycles from job acceptance to result"),
    Reg("ACQ_PASSES", 0x14, RO, [f("COUNT", 31, 0, "csr.acq_status.passes_done")], "Search passes done"),
    Reg("ACQ_JOBS_DONE", 0x18, RO, [f("COUNT", 15, 0, "csr.acq_status.jobs_done")], "Jobs finished"),
])

JOB = Block("Search job window", 0x0640, [
    Reg("JOB_CTRL", 0x00, RW, [
        f("TAG", 7, 0, desc="Host label returned with the result"),
        f("ANTENNA", 8, 8),
        f("NEW_SNAPSHOT", 9, 9, desc="Search a new snapshot rather than reuse the frozen one"),
        f("HANDOFF", 10, 10, desc="Start a channel from a passing result"),
        f("AUTO_ASSIGN", 11, 11, desc="Take the lowest free channel rather than CHANNEL"),
        f("CHANNEL", 21, 16, desc="Channel started when AUTO_ASSIGN is clear"),
    ], "Job label, antenna and handoff"),
    Reg("JOB_PILOT_CODE", 0x04, RW, [f("W", 12, 0), f("P", 29, 16)], "Pilot primary code Weil index and phase"),
    Reg("JOB_DATA_CODE", 0x08, RW, [f("W", 12, 0), f("P", 29, 16)], "Data primary code Weil index and phase"),
    Reg("JOB_SEC_CODE", 0x0C, RW, [f("W", 10, 0), f("P", 27, 16)], "Pilot secondary code Weil index and phase"),
    Reg("JOB_DOPPLER", 0x10, RW, [
        f("CENTRE", 15, 0, desc="Centre Doppler, signed fine bins of 62.5 Hz"),
        f("COARSE_BINS", 19, 16, desc="Coarse bins of 1 kHz, 1 to 11"),
    ], "Doppler range"),
    Reg("JOB_BLOCKS", 0x14, RW, [f("FIRST", 8, 0), f("LAST", 24, 16)], "Code blocks searched"),
    Reg("JOB_SEARCH", 0x18, RW, [
        f("NONCOH_COUNT", 2, 0, desc="Snapshots summed, 1 to 4"),
        f("POWER_SHIFT", 12, 8, desc="Right shift of each bin power"),
    ], "Noncoherent count and power shift"),
    Reg("JOB_THRESHOLDS", 0x1C, RW, [
        f("T1", 15, 0, desc="Peak over noise mean, unsigned 8.8"),
        f("T2", 31, 16, desc="Peak over runner-up, unsigned 8.8"),
    ], "Ratio-test thresholds"),
    Reg("JOB_PUSH", 0x20, WO, [f("PUSH", 0, 0, desc="Write one to push the window into the job queue")],
        "Job push strobe. Reads zero"),
])

EVENT = Block("Event window", 0x0680, [
    Reg("EVENT_HEAD", 0x00, RO, [
        f("VALID", 0, 0, "csr.mgr_status.event_valid", desc="The window holds an event"),
        f("KIND", 6, 4, "csr.mgr_status.event_head.kind",
          desc="RESULT 0, STARTED 1, LOST 2, RELEASED 3, NO_CHANNEL 4, NOTCH 5"),
        f("CHANNEL", 13, 8, "csr.mgr_status.event_head.channel"),
        f("GEN", 23, 16, "csr.mgr_status.event_head.gen"),
    ], "Oldest event: kind, channel and generation"),
    Reg("EVENT_JOB", 0x04, RO, [
        f("TAG", 7, 0, "csr.mgr_status.event_head.result.job.tag"),
        f("PASS", 8, 8, "csr.mgr_status.event_head.result.pass", desc="The ratio tests passed"),
        f("ANTENNA", 9, 9, "csr.mgr_status.event_head.result.antenna"),
        f("REACQ", 10, 10, "csr.mgr_status.event_head.result.job.reacq", desc="Reacquisition search"),
    ], "Search that the event reports"),
    Reg("EVENT_N0_LO", 0x08, RO, [f("SAMPLE", 31, 0, "csr.mgr_status.event_head.result.n0[31:0]")],
        "Sample n0 of the searched snapshot, bits 31:0"),
    Reg("EVENT_N0_HI", 0x0C, RO, [
        f("SAMPLE", 15, 0, "csr.mgr_status.event_head.result.n0[47:32]"),
        f("FRAC", 31, 24, "csr.mgr_status.event_head.result.n0_frac", desc="Fraction of n0, 2^-8 sample"),
    ], "Sample n0 bits 47:32 and its fraction"),
    Reg("EVENT_PEAK0_POWER", 0x10, RO, [f("POWER", 31, 0, "csr.mgr_status.event_head.result.peaks[0].power")],
        "Power of peak 1"),
    Reg("EVENT_PEAK0_PLACE", 0x14, RO, [
        f("CODE_PHASE", 15, 0, "csr.mgr_status.event_head.result.peaks[0].code_phase", desc="Quarter chips at n0"),
        f("DOPPLER", 31, 16, "csr.mgr_status.event_head.result.peaks[0].doppler", desc="Signed fine bins"),
    ], "Code phase and Doppler of peak 1"),
    Reg("EVENT_PEAK1_POWER", 0x18, RO, [f("POWER", 31, 0, "csr.mgr_status.event_head.result.peaks[1].power")],
        "Power of peak 2"),
    Reg("EVENT_PEAK1_PLACE", 0x1C, RO, [
        f("CODE_PHASE", 15, 0, "csr.mgr_status.event_head.result.peaks[1].code_phase", desc="Quarter chips at n0"),
        f("DOPPLER", 31, 16, "csr.mgr_status.event_head.result.peaks[1].doppler", desc="Signed fine bins"),
    ], "Code phase and Doppler of peak 2"),
    Reg("EVENT_PEAK2_POWER", 0x20, RO, [f("POWER", 31, 0, "csr.mgr_status.event_head.result.peaks[2].power")],
        "Power of peak 3"),
    Reg("EVENT_PEAK2_PLACE", 0x24, RO, [
        f("CODE_PHASE", 15, 0, "csr.mgr_status.event_head.result.peaks[2].code_phase", desc="Quarter chips at n0"),
        f("DOPPLER", 31, 16, "csr.mgr_status.event_head.result.peaks[2].doppler", desc="Signed fine bins"),
    ], "Code phase and Doppler of peak 3"),
    Reg("EVENT_PEAK3_POWER", 0x28, RO, [f("POWER", 31, 0, "csr.mgr_status.event_head.result.peaks[3].power")],
        "Power of peak 4"),
    Reg("EVENT_PEAK3_PLACE", 0x2C, RO, [
        f("CODE_PHASE", 15, 0, "csr.mgr_status.event_head.result.peaks[3].code_phase", desc="Quarter chips at n0"),
        f("DOPPLER", 31, 16, "csr.mgr_status.event_head.result.peaks[3].doppler", desc="Signed fine bins"),
    ], "Code phase and Doppler of peak 4"),
    Reg("EVENT_NOISE", 0x30, RO, [f("MEAN", 31, 0, "csr.mgr_status.event_head.result.noise_mean")],
        "Noise mean of the search"),
    Reg("EVENT_POP", 0x34, WO, [f("POP", 0, 0, desc="Write one to drop the oldest event")],
        "Event pop strobe. Reads zero"),
])

BANK = Block("Channel shadow banks", 0x1000, [
    Reg("CH_REF_SAMPLE_LO", 0x00, RW, [f("SAMPLE", 31, 0)], "Reference sample 31:0 (START)"),
    Reg("CH_REF_SAMPLE_HI", 0x04, RW, [f("SAMPLE", 15, 0)], "Reference sample 47:32"),
    Reg("CH_MOVE_SAMPLE_LO", 0x08, RW, [f("SAMPLE", 31, 0)], "Move sample 31:0 (MOVE), apply sample of a rate write"),
    Reg("CH_MOVE_SAMPLE_HI", 0x0C, RW, [f("SAMPLE", 15, 0)], "Move sample 47:32"),
    Reg("CH_REF_CODE", 0x10, RW, [
        f("CHIP", 13, 0, desc="Chip index 0 to 10229"),
        f("MS", 19, 16, desc="Millisecond index, not used by the manager"),
        f("SEC", 30, 20, desc="Secondary index 0 to 1799"),
    ], "Code phase at the reference sample, whole chips"),
    Reg("CH_REF_CODE_FRAC", 0x14, RW, [f("FRAC", 31, 0)],
        "Chip fraction at the reference sample, 2^-32 chip. A rate write takes the code rate from it"),
    Reg("CH_CARR_RATE", 0x18, RW, [f("RATE", 31, 0)], "Carrier rate, signed, 2^-32 cycle per sample"),
    Reg("CH_DATA_CODE", 0x1C, RW, [f("W", 12, 0), f("P", 29, 16)], "Data primary code Weil index and phase"),
    Reg("CH_PILOT_CODE", 0x20, RW, [f("W", 12, 0), f("P", 29, 16)], "Pilot primary code Weil index and phase"),
    Reg("CH_SEC_CODE", 0x24, RW, [f("W", 10, 0), f("P", 27, 16)], "Pilot secondary code Weil index and phase"),
    Reg("CH_SETUP", 0x28, RW, [
        f("CODE_SPACING", 7, 0), f("SUBC_SPACING", 15, 8), f("ANTENNA", 16, 16),
    ], "Tap spacings and antenna"),
    Reg("CH_LOOP_CFG0", 0x2C, RW, [f("PLL_K1", 15, 0), f("PLL_K2", 31, 16)], "PLL gains"),
    Reg("CH_LOOP_CFG1", 0x30, RW, [f("PLL_K3", 15, 0), f("FLL_K1", 31, 16)], "PLL and FLL gains"),
    Reg("CH_LOOP_CFG2", 0x34, RW, [f("FLL_K2", 15, 0), f("DLL_K1", 31, 16)], "FLL and DLL gains"),
    Reg("CH_LOOP_CFG3", 0x38, RW, [f("SLL_K1", 15, 0)], "SLL gain"),
    Reg("CH_LOCK_CFG", 0x3C, RW, [
        f("COHERENT_EPOCHS", 3, 0), f("LOCK_COUNT", 11, 4), f("REACQUIRE", 12, 12), f("STREAM_MODE", 13, 13),
        f("CN0_LOCK_MIN", 31, 16),
    ], "Integration, lock detection, reacquisition and dump streaming"),
], count=48, stride=0x40, index="ch", present="ch < NUM_CHANNELS",
    absent_note="Banks at and above the build's channel count read zero and ignore writes.")

BLOCKS = [GLOBAL, FE, NOTCH, LANES, LOOP, MGR, MEAS, RING, RAW, TIMING, ACQ, JOB, EVENT, BANK]


def reg_masks(reg):
    mask = 0
    for fld in reg.fields:
        mask |= fld.mask
    return mask


# C header
def write_header(path):
    out = []
    out.append("/* B1C baseband registers, generated by sw/include/kg_b1c_regs_gen.py */")
    out.append("#ifndef KG_B1C_REGS_H")
    out.append("#define KG_B1C_REGS_H")
    out.append("")
    out.append("/* Field masks are in place: (value & MASK) >> SHIFT extracts a field. */")
    out.append("")
    out.append("#define KG_BLOCK_MAGIC 0x4B47B1C0u")
    out.append("#define KG_MAX_CHANNELS 48u")
    out.append("#define KG_CHAN_BANK_BASE 0x%04Xu" % BANK.base)
    out.append("#define KG_CHAN_BANK_STRIDE 0x%02Xu" % BANK.stride)
    out.append("#define KG_CHAN_BANK(ch) (KG_CHAN_BANK_BASE + (ch) * KG_CHAN_BANK_STRIDE)")
    out.append("")
    out.append("/* Commit operations */")
    for name, code in [("NOP", 0), ("START", 1), ("STOP", 2), ("RELEASE", 3), ("MOVE", 4), ("LOOP", 5)]:
        out.append("#define KG_CMD_OP_%s %du" % (name, code))
    out.append("")
    out.append("/* Interrupt bits */")
    for i, n in enumerate(IRQ_NAMES):
        out.append("#define KG_IRQ_%s %d" % (n, i))
    out.append("")
    out.append("/* Event kinds */")
    for name, code in EVENT_NAMES:
        out.append("#define KG_EVENT_%s %du" % (name, code))
    out.append("")
    out.append("/* Record flag bits, in the flags byte of word 0 */")
    for i, n in enumerate(FLAG_NAMES):
        out.append("#define KG_FLAG_%s (1u << %d)" % (n, i))
    for blk in BLOCKS:
        out.append("")
        out.append("/* %s */" % blk.title)
        if blk.count > 1:
            out.append("#define KG_%s_COUNT %du" % (blk.regs[0].name.split("_")[0], blk.count))
            out.append("#define KG_%s_STRIDE 0x%02Xu" % (blk.regs[0].name.split("_")[0], blk.stride))
        for reg in blk.regs:
            if blk is BANK:
                out.append("#define KG_BANK_%s 0x%02Xu" % (reg.name, reg.offset))
                out.append("#define KG_REG_%s(%s) (KG_CHAN_BANK(%s) + KG_BANK_%s)" %
                           (reg.name, blk.index, blk.index, reg.name))
            elif blk.count > 1:
                out.append("#define KG_REG_%s(%s) (0x%04Xu + (%s) * 0x%02Xu)" %
                           (reg.name, blk.index, blk.base + reg.offset, blk.index, blk.stride))
            else:
                out.append("#define KG_REG_%s 0x%04Xu" % (reg.name, blk.base + reg.offset))
            for fld in reg.fields:
                out.append("#define KG_%s_%s_SHIFT %d" % (reg.name, fld.name, fld.lsb))
                out.append("#define KG_%s_%s_MASK 0x%08Xu" % (reg.name, fld.name, fld.mask))
    out.append("")
    out.append("#endif")
    path.write_text("\n".join(out) + "\n")


# Register tables for the specification
def rst_table(rows, header):
    widths = [max(len(str(r[i])) for r in rows + [header]) for i in range(len(header))]
    line = "  ".join("=" * w for w in widths)
    fmt = lambda r: "  ".join(str(c).ljust(w) for c, w in zip(r, widths)).rstrip()
    return [line, fmt(header), line] + [fmt(r) for r in rows] + [line]


def reset_text(fld):
    text = fld.reset
    named = {"BUILD_ID": "build", "NUM_ANTENNAS": "build", "NUM_CHANNELS": "build", "CYCLES_PER_SAMPLE": "build",
             "SAMPLES_PER_CHIP": "build", "NUM_LANES": "build", "DECIMATION": "build", "FULL_QMBOC": "build",
             "REAL_IF_INPUT": "build", "HAS_TIMING_PORTS": "build", "NUM_HYPOTHESES": "build",
             "SAMPLE_RATE_HZ / 1000": "build", "DEFAULT_APPLY_DELAY": "240 or 96",
             NOTCH_SETTLE_RESET: "122,760,000 or 49,104,000", NOTCH_LEVEL_RESET: "49 or 15",
             NOTCH_OFF_RESET: "16,384 or 24,576", NOTCH_Z_RESET: "0 or 8,192"}
    named.update({HANDOFF_RESET[name]: "%d or %d" % gains for name, gains in HANDOFF_GAINS.items()})
    if text in named:
        return named[text]
    if "'h" in text:
        return "0x" + text.split("'h")[1]
    return text


def write_rst(path):
    text = path.read_text() if path.exists() else ""
    marker = "Register tables\n---------------"
    head = text.split(marker)[0].rstrip() + "\n\n" if marker in text else text
    out = [marker, ""]
    out.append("Offsets are byte addresses. Reset values marked build come from the build parameters, and")
    out.append("bank words have no reset value.")
    for blk in BLOCKS:
        out.append("")
        out.append(blk.title)
        out.append("~" * len(blk.title))
        out.append("")
        if blk.count > 1:
            out.append("There are %d copies at 0x%04X + %s x 0x%X." % (blk.count, blk.base, blk.index, blk.stride))
            out.append("The offsets below are those of copy 0.")
        if blk.absent_note:
            out.append(blk.absent_note)
        if blk.count > 1 or blk.absent_note:
            out.append("")
        rows = []
        for reg in blk.regs:
            for k, fld in enumerate(reg.fields):
                offset = "0x%04X" % (blk.base + reg.offset) if k == 0 else ""
                name = reg.name if k == 0 else ""
                acc = reg.access if k == 0 else ""
                bits = "%d" % fld.lsb if fld.msb == fld.lsb else "%d:%d" % (fld.msb, fld.lsb)
                reset = "none" if blk is BANK else ("0" if reg.access == WO else reset_text(fld))
                rows.append([offset, name, acc, bits, fld.name, reset, fld.desc or (reg.desc if k == 0 else "")])
        out += rst_table(rows, ["offset", "register", "access", "bits", "field", "reset", "description"])
    path.write_text(head + "\n".join(out) + "\n")


# Testbench register model
def write_svh(path):
    out = ["// Register model tables, generated by sw/include/kg_b1c_regs_gen.py", ""]
    entries = []
    for blk in BLOCKS:
        if blk is BANK:
            continue
        for idx in range(blk.count):
            for reg in blk.regs:
                entries.append((blk, idx, reg))
    out.append("localparam int NUM_MAP_REGS = %d;" % len(entries))
    out.append("")
    for blk in BLOCKS:
        if blk.count == 1:
            for reg in blk.regs:
                out.append("localparam logic [15:0] KG_REG_%s = 16'h%04X;" % (reg.name, blk.base + reg.offset))
    out.append("localparam logic [15:0] KG_CHAN_BANK_BASE = 16'h%04X;" % BANK.base)
    out.append("localparam int KG_CHAN_BANK_STRIDE = %d;" % BANK.stride)
    for reg in BANK.regs:
        out.append("localparam int KG_BANK_%s = %d;" % (reg.name, reg.offset))
    out.append("")
    out.append("typedef enum int {ACC_RO, ACC_RW, ACC_W1C, ACC_WO} access_e;")
    out.append("")
    out.append("typedef struct {")
    out.append("  string name;")
    out.append("  logic [15:0] offset;")
    out.append("  access_e access;")
    out.append("  logic [31:0] mask;")
    out.append("  bit present;")
    out.append("  bit latch;")
    out.append("  bit latched;")
    out.append("  bit drives;")
    out.append("} map_entry_t;")
    out.append("")
    out.append("function automatic map_entry_t map_entry(int k);")
    out.append("  map_entry_t e;")
    out.append("  case (k)")
    for k, (blk, idx, reg) in enumerate(entries):
        cond = blk.present.replace(blk.index, str(idx)) if blk.index else blk.present
        name = reg.name + ("[%d]" % idx if blk.count > 1 else "")
        drives = reg.access == RW and all(fld.src for fld in reg.fields)
        out.append("    %d: e = '{\"%s\", 16'h%04X, ACC_%s, 32'h%08X, (%s), %d, %d, %d};" %
                   (k, name, blk.base + blk.stride * idx + reg.offset, reg.access, reg_masks(reg), cond,
                    1 if reg.latch else 0, 1 if reg.latched else 0, 1 if drives else 0))
    out.append("    default: e = '{\"none\", 16'h0000, ACC_RO, 32'h0, 1'b0, 0, 0, 0};")
    out.append("  endcase")
    out.append("  return e;")
    out.append("endfunction")
    out.append("")
    # Reset values
    out.append("function automatic logic [31:0] map_reset(int k);")
    out.append("  logic [31:0] v;")
    out.append("  v = '0;")
    out.append("  case (k)")
    for k, (blk, idx, reg) in enumerate(entries):
        if reg.access in (RW,) or blk is GLOBAL and reg.access == RO and reg.fields[0].src and \
                not reg.fields[0].src.startswith("csr."):
            parts = []
            for fld in reg.fields:
                if fld.reset != "0":
                    parts.append("v[%d:%d] = %d'(%s);" % (fld.msb, fld.lsb, fld.width, fld.reset))
            if parts:
                out.append("    %d: begin" % k)
                for p in parts:
                    out.append("      " + p)
                out.append("    end")
    out.append("    default: ;")
    out.append("  endcase")
    out.append("  return v;")
    out.append("endfunction")
    out.append("")
    # Read-only sources
    out.append("// Value of a read-only register from the csr inputs")
    out.append("function automatic logic [31:0] map_status(int k);")
    out.append("  logic [31:0] v;")
    out.append("  v = '0;")
    out.append("  case (k)")
    for k, (blk, idx, reg) in enumerate(entries):
        if reg.access != RO:
            continue
        lines = []
        for fld in reg.fields:
            if fld.src is None:
                continue
            src = fld.src.replace("{i}", str(idx))
            lines.append("v[%d:%d] = %d'(%s);" % (fld.msb, fld.lsb, fld.width, src))
        if lines:
            out.append("    %d: begin" % k)
            for l in lines:
                out.append("      " + l)
            out.append("    end")
    out.append("    default: ;")
    out.append("  endcase")
    out.append("  return v;")
    out.append("endfunction")
    out.append("")
    # Configuration outputs
    out.append("// Value of a read-write register as seen on the csr outputs")
    out.append("function automatic logic [31:0] map_config(int k);")
    out.append("  logic [31:0] v;")
    out.append("  v = '0;")
    out.append("  case (k)")
    for k, (blk, idx, reg) in enumerate(entries):
        if reg.access != RW or not all(fld.src for fld in reg.fields):
            continue
        out.append("    %d: begin" % k)
        for fld in reg.fields:
            src = fld.src.replace("{i}", str(idx))
            out.append("      v[%d:%d] = %d'(%s);" % (fld.msb, fld.lsb, fld.width, src))
        out.append("    end")
    out.append("    default: ;")
    out.append("  endcase")
    out.append("  return v;")
    out.append("endfunction")
    out.append("")
    # Bank word masks
    out.append("localparam logic [15:0][31:0] BANK_MASKS = {")
    masks = ["32'h%08X" % reg_masks(r) for r in reversed(BANK.regs)]
    out.append("    " + ",\n    ".join(masks))
    out.append("};")
    path.write_text("\n".join(out) + "\n")


def main():
    root = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else pathlib.Path(".")
    write_header(root / "sw/include/kg_b1c_regs.h")
    write_rst(root / "doc/spec/registers.rst")
    write_svh(root / "dv/unit/regfile/kg_regmap_tb.svh")
    print("register map: %d blocks written" % len(BLOCKS))


if __name__ == "__main__":
    main()
