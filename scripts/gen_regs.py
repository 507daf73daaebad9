#!/usr/bin/env python3
"""Eburonia-BC register description"""

import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
HEADER = ROOT / "sw" / "ebc_regs.h"
DOC = ROOT / "doc" / "registers.inc.rst"

ID_VALUE = 0xEBC00100
NUM_BEAMS = 10
NUM_RAM_GROUPS = 11
NUM_LINKS = 2
ARM_GUARD = 1024
CANCEL_MARGIN = 256
TABLE_TIMEOUT = 64

ARM_REASONS = [
    ("OK", "Accepted"),
    ("UNLOCKED", "Arm: the time base is not locked"),
    ("TARGETS", "The mask is empty, or names a stream at or above NumStreams, or a beam when BeamEnable is clear"),
    ("PAST", "C is at or before T + 1,024"),
    ("BUSY", "A named target already has an arm pending or draining"),
    ("DUPLICATE", "C equals the count of another pending arm"),
    ("BEAM_ALIGN", "A beam is named and C is not a multiple of 8,192"),
    ("STREAM_ALIGN", "C is not a multiple of 512 and a frame boundary of every named stream at its active and "
                     "its shadow length"),
    ("NO_ARM", "Cancel: no arm is pending or draining at count C"),
    ("TOO_LATE", "Cancel: C is at or before T + 256, so the arm lands"),
    ("RELOCK", "A relock cancelled the pending arms"),
]
DEFAULT_BUILD = {"streams": 4, "max_log2n": 13, "beams": 1, "spectrometer": 1, "skew_rows": 1024}
DEADLINE_RESET = 12000

BY_STREAM = "stream"
BY_LINK = "link that the engine sends on (0 east, 1 west)"
RAM_GROUPS = [
    ("window", BY_STREAM),
    ("resampler coefficients", BY_STREAM),
    ("history", BY_STREAM),
    ("prototype", BY_STREAM),
    ("FFT delay lines", BY_STREAM),
    ("reorder buffer", BY_STREAM),
    ("gain", BY_STREAM),
    ("output FIFO", "0"),
    ("skew buffer, one copy per engine", BY_LINK),
    ("receive queue, staging buffer and transmit queue of one engine (address bits 19:16 name the RAM)", BY_LINK),
    ("spectrometer", BY_STREAM),
]

# Access types
#   RO   read only, writes are ignored
#   RW   read and write
#   WO   write only, reads return 0
#   W1C  a 1 written to a bit clears it
#   RC   read only, a write of any value clears it
#   TBL  indirect table data


class Field:
    def __init__(self, name, msb, lsb, reset, text, reset_text=None):
        self.name = name
        self.msb = msb
        self.lsb = lsb
        self.reset = reset
        self.text = text
        self.reset_text = reset_text

    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb


class Reg:
    def __init__(self, name, offset, access, text, fields, index=None, directed=False, when=None):
        self.name = name
        self.offset = offset
        self.access = access
        self.text = text
        self.fields = fields
        self.index = index
        self.directed = directed
        self.when = when

    def reset(self, build):
        value = 0
        for field in self.fields:
            reset = field.reset(build) if callable(field.reset) else field.reset
            value |= reset << field.lsb
        return value

    def mask(self):
        value = 0
        for field in self.fields:
            value |= field.mask()
        return value


class Block:
    def __init__(self, name, prefix, base, indices, regs, text, directed=False):
        self.name = name
        self.prefix = prefix
        self.base = base
        self.indices = indices
        self.regs = regs
        self.text = text
        self.directed = directed


def delay_limit(build):
    return min(15000, 16 * build["skew_rows"] - 2740, 6 * (1 << build["max_log2n"]) - 2228)


def one(name, reset, text):
    return [Field(name, 31, 0, reset, text)]


def counter(name, offset, text, index=None, directed=False):
    return Reg(name, offset, "RC", text, one("count", 0, "Saturating event count"), index, directed)


def diff_regs(name, base, text):
    return [
        Reg(name + "_LO", base, "RW", text + " bits 31:0", one("low", 0, "Bits 31:0"), ("i", 4, 8)),
        Reg(name + "_HI", base + 4, "RW", text + " bits 47:32",
            [Field("high", 15, 0, 0, "Bits 47:32")], ("i", 4, 8)),
    ]


STATUS_FIELDS = [
    Field("loss_of_lock", 0, 0, 0, "The time base lost lock"),
    Field("ram_sec", 1, 1, 0, "A RAM corrected a single-bit error"),
    Field("ram_ded", 2, 2, 0, "A RAM detected a double-bit error"),
    Field("fft_overflow", 3, 3, 0, "An FFT frame of any stream overflowed"),
    Field("requant_sat", 4, 4, 0, "A requantizer of any stream saturated"),
    Field("out_drop", 5, 5, 0, "The output dropped a packet"),
    Field("delay_clamp", 6, 6, 0, "A stream's delay was clamped"),
    Field("delay_jump", 7, 7, 0, "A stream's delay jumped"),
    Field("ingest_overflow", 8, 8, 0, "The ingest FIFO was full with TVALID high"),
    Field("arm_reject", 9, 9, 0, "An arm or a cancel was refused, or a relock cancelled arms"),
    Field("arm_landed", 10, 10, 0, "An arm was released after its landing"),
    Field("table_timeout", 11, 11, 0, "A posted table write got no answer and was dropped"),
]

TARGET_FIELDS = [
    Field("streams", 3, 0, 0, "Bit s names stream s"),
    Field("beams", 25, 16, 0, "Bit 16 + n names beam n"),
]


def targets(what):
    return [
        Field("streams", 3, 0, 0, f"Streams {what}, bit s for stream s"),
        Field("beams", 25, 16, 0, f"Beams {what}, bit 16 + n for beam n"),
    ]


MASK_FIELDS = [Field(f.name, f.msb, f.lsb, 0, "Enables the interrupt of STATUS." + f.name)
               for f in STATUS_FIELDS]

GLOBAL = Block("Node registers", "", 0x0000, [], [
    Reg("ID", 0x000, "RO", "Block identifier", one("id", ID_VALUE, "Reads 0xEBC00100")),
    Reg("NODE_ID", 0x004, "RW", "Node identifier for output headers",
        [Field("node", 15, 0, 0, "Node identifier")]),
    Reg("CONFIG", 0x008, "RO", "Build parameters", [
        Field("streams", 2, 0, lambda b: b["streams"], "NumStreams"),
        Field("max_log2n", 7, 4, lambda b: b["max_log2n"], "MaxLog2N"),
        Field("beams", 8, 8, lambda b: b["beams"], "BeamEnable"),
        Field("spectrometer", 9, 9, lambda b: b["spectrometer"], "SpectrometerEnable"),
    ]),
    Reg("INGEST_CFG", 0x00C, "RW", "Ingest settings", [
        Field("playout", 5, 0, 32, "Playout delay in samples, 2 to 48"),
        Field("lol_limit", 31, 16, 256, "Loss-of-lock run limit"),
    ], directed=True),
    Reg("RELOCK", 0x010, "WO", "Relock the time base",
        [Field("relock", 0, 0, 0, "Writing 1 relocks the time base")], directed=True),
    Reg("STATUS", 0x014, "W1C", "Sticky event status", STATUS_FIELDS, directed=True),
    Reg("IRQ_MASK", 0x018, "RW", "Interrupt enables, 1 enables", MASK_FIELDS),
    Reg("LOCK", 0x01C, "RO", "Lock state", [
        Field("locked", 0, 0, 0, "The time base is locked"),
        Field("ram_ready", 1, 1, 0, "Every RAM has finished its clear after reset"),
    ], directed=True),
    Reg("TIME_LO", 0x020, "RO", "Time base bits 31:0, latches TIME_HI",
        one("count_lo", 0, "T bits 31:0"), directed=True),
    Reg("TIME_HI", 0x024, "RO", "Time base bits 63:32 latched by the last TIME_LO read",
        one("count_hi", 0, "T bits 63:32"), directed=True),
    Reg("ECC_INJECT", 0x028, "RW", "Error injection into RAM writes", [
        Field("enable", 0, 0, 0, "Invert stored bits of every word written to the group"),
        Field("group", 4, 1, 0, "RAM group"),
        Field("double", 5, 5, 0, "Invert bit_b as well as bit_a"),
        Field("bit_a", 15, 6, 0, "First inverted bit of the stored code word"),
        Field("bit_b", 25, 16, 0, "Second inverted bit of the stored code word"),
    ]),
    Reg("ECC_CAPTURE", 0x02C, "RC", "Last double-bit error", [
        Field("addr", 19, 0, 0, "Word address"),
        Field("group", 23, 20, 0, "RAM group"),
        Field("instance", 25, 24, 0, "Stream or link of the RAM, as the RAM group table gives"),
        Field("valid", 31, 31, 0, "A double-bit error was captured"),
    ], directed=True),
    Reg("RING_CFG", 0x030, "RW", "Ring settings",
        [Field("hop_limit", 7, 0, 15, "Packets with this many hops or more are dropped")]),
    Reg("SCRUB_CFG", 0x034, "RW", "Background scrubber",
        [Field("rate", 3, 0, 10, "One scrub step every 2^rate cycles, 0 stops the scrubber")]),
    Reg("ARM_TARGETS", 0x040, "RW", "Targets of the next arm or cancel", TARGET_FIELDS),
    Reg("ARM_COUNT_LO", 0x044, "RW", "Landing count C bits 31:0", one("count_lo", 0, "C bits 31:0")),
    Reg("ARM_COUNT_HI", 0x048, "RW", "Landing count C bits 63:32", one("count_hi", 0, "C bits 63:32")),
    Reg("ARM_CMD", 0x04C, "WO", "Arm or cancel command", [
        Field("arm", 0, 0, 0, "Writing 1 arms ARM_TARGETS at ARM_COUNT"),
        Field("cancel", 1, 1, 0, "Writing 1 cancels the arm at ARM_COUNT"),
    ], directed=True),
    Reg("ARM_RESULT", 0x050, "RO", "Result of the last command, waits for a running check", [
        Field("reason", 3, 0, 0, "0 accepted, else the reason code"),
        Field("cancel", 4, 4, 0, "The result belongs to a cancel or a relock"),
    ], directed=True),
    Reg("ARM_PENDING", 0x054, "RO", "Targets with an arm before its count", targets("with an arm pending"), directed=True),
    Reg("ARM_DRAINING", 0x058, "RO", "Targets with an arm past its count and not yet released",
        targets("with an arm draining"), directed=True),
    Reg("ACTIVE_BANKS", 0x05C, "RO", "Active bank of every target", targets("whose bank 1 is active"),
        directed=True),
], "Identification, ingest settings, status, interrupt, time base readout, error injection, ring settings, "
   "scrubber rate and arms.")

NODE_COUNTERS = Block("Node counters", "CNT_", 0x0100, [], [
    counter("FILLED", 0x00, "Slots filled with flagged zeros"),
    counter("STALE", 0x04, "Stale beats dropped"),
    counter("OUT_OF_WINDOW", 0x08, "Beats dropped outside the lock window"),
    counter("INGEST_OVERFLOW", 0x0C, "Ingest cycles with TVALID high and the FIFO full"),
    counter("LOSS_OF_LOCK", 0x10, "Loss-of-lock events"),
    counter("ARM_REJECT", 0x14, "Arms and cancels refused, and relocks that cancelled arms"),
], "Ingest and arm counters of the node. The ingest counters count whether or not a stream runs.")

STREAM_COUNTERS = Block("Stream counters", "CNT_", 0x0140, [("s", "streams", 0x20)], [
    counter("CLAMP", 0x00, "Resampler outputs with a clamped delay"),
    counter("JUMP", 0x04, "Delay jumps"),
    counter("FFT_OVERFLOW", 0x08, "FFT frames that overflowed"),
    counter("REQUANT_SAT", 0x0C, "Requantizer saturations"),
    counter("OUT_DROP", 0x10, "Output packets dropped"),
], "Counters of stream s.")

STREAM_RING_COUNTERS = Block("Stream ring counters", "CNT_", 0x0154, [("s", "ring_streams", 0x20)], [
    counter("BLANK", 0x00, "Beam rows blanked"),
    counter("TAG_MISS", 0x04, "Skew-buffer reads with a tag miss"),
    counter("BEAM_SAT", 0x08, "Beam rows with a saturated sum"),
], "Ring counters of stream s. Present when BeamEnable is set.")

LINK_COUNTERS = Block("Link counters", "CNT_LINK_", 0x0400, [("l", "links", 0x40)], [
    counter("DROP_CRC", 0x00, "Packets dropped, CRC"),
    counter("DROP_LATE", 0x04, "Packets dropped, late"),
    counter("DROP_EARLY", 0x08, "Packets dropped, early"),
    counter("DROP_MISMATCH", 0x0C, "Packets dropped, mismatch"),
    counter("DROP_HOPS", 0x10, "Packets dropped, hop limit"),
    counter("DROP_RX_FULL", 0x14, "Packets dropped, receive queue full"),
    counter("SKIP_SENT", 0x18, "Skip packets sent"),
    counter("GENERATED", 0x1C, "Packets generated"),
    counter("TX_FLITS", 0x20, "Valid flits sent, cleared together with CYCLES"),
    counter("CYCLES", 0x24, "Core cycles, cleared together with TX_FLITS", directed=True),
    counter("BEAM_OUT_DROP", 0x28, "Tail beam packets dropped at the output"),
    counter("BLANK", 0x2C, "Beam rows blanked by the engine that sends on link l"),
    counter("TAG_MISS", 0x30, "Skew-buffer reads with a tag miss by the engine that sends on link l"),
], "Counters of link l (0 east, 1 west). Present when BeamEnable is set.")

SPEC_COUNTERS = Block("Spectrometer counters", "CNT_SPEC_", 0x01C0, [("s", "spec_streams", 0x8)], [
    counter("DUMP", 0x0, "Integrations dumped"),
    counter("DROP", 0x4, "Spectrometer packets dropped at the output"),
], "Spectrometer counters of stream s. Present when SpectrometerEnable is set.")

STREAM_INGEST_COUNTERS = Block("Stream ingest counters", "CNT_STREAM_", 0x0380, [("s", "streams", 0x10)], [
    counter("FILLED", 0x0, "Slots filled with flagged zeros while stream s runs"),
    counter("STALE", 0x4, "Stale beats dropped while stream s runs"),
    counter("OUT_OF_WINDOW", 0x8, "Beats dropped outside the lock window while stream s runs"),
], "Ingest counters of stream s. An event counts here when the settings that hold count T for the "
   "stream have enable set.")

RAM_COUNTERS = Block("RAM error counters", "CNT_", 0x0300, [("g", "groups", 0x8)], [
    counter("SEC", 0x0, "Corrected single-bit errors"),
    counter("DED", 0x4, "Detected double-bit errors"),
], "Counters of RAM group g.")

TABLE = Block("Table window", "", 0x0200, [], [
    Reg("TBL_SEL", 0x0, "RW", "Table selection", [
        Field("table", 3, 0, 0, "0 gain, 1 resampler coefficients, 2 prototype, 3 beam"),
        Field("streams", 7, 4, 1, "Stream mask"),
        Field("bank", 8, 8, 0, "Bank of a banked table"),
    ]),
    Reg("TBL_INDEX", 0x4, "RW", "Table word index, steps after every TBL_DATA transfer",
        [Field("index", 15, 0, 0, "Word index")]),
    Reg("TBL_DATA", 0x8, "TBL", "Table word at TBL_INDEX", one("data", 0, "Table word"), directed=True),
], "Indirect access to the gain, resampler coefficient and prototype tables.")

STREAM = Block("Stream state", "STREAM_", 0x1000, [("s", "streams", 0x200)], [
    Reg("STATUS", 0x000, "RO", "Start and stop state", [
        Field("running", 0, 0, 0, "The active settings have enable set"),
        Field("start_pending", 1, 1, 0, "A start is pending"),
        Field("stop_pending", 2, 2, 0, "A stop is pending"),
        Field("active_bank", 3, 3, 0, "Active bank"),
        Field("arm_pending", 4, 4, 0, "An arm is pending"),
        Field("arm_draining", 5, 5, 0, "An arm is draining"),
    ], directed=True),
], "State of stream s.")

STREAM_BANK = Block("Stream banks", "STREAM_", 0x1100, [("s", "streams", 0x200), ("b", "banks", 0x80)], [
    Reg("CTRL", 0x00, "RW", "Stream control", [
        Field("enable", 0, 0, 0, "Stream enable"),
        Field("log2n", 4, 1, lambda b: b["max_log2n"], "log2 of the FFT length, 8 to MaxLog2N"),
        Field("out_fmt", 5, 5, 0, "Output format, 0 for 8+8, 1 for 4+4"),
        Field("dither", 6, 6, 0, "Rotator dither"),
        Field("model_load", 7, 7, 0, "Restart the delay and phase model from this bank"),
        Field("gain_bank", 8, 8, 0, "Gain table bank"),
    ], directed=True),
    Reg("EPOCH", 0x04, "RW", "Configuration epoch", [Field("epoch", 15, 0, 0, "Epoch")]),
    Reg("FFT_SCALE", 0x08, "RW", "FFT scaling schedule",
        [Field("scale", 12, 0, 0x1FFF, "Bit s-1 halves the output of stage s")]),
    Reg("SPEC_CFG", 0x0C, "RW", "Spectrometer integration, present when SpectrometerEnable is set",
        [Field("frames", 15, 0, 0, "Integration length in frames, raised to 8,192 / N"),
         Field("enable", 16, 16, 0, "Integrate and dump this stream")],
        when="spectrometer"),
] + diff_regs("DELAY_DIFF", 0x10, "Delay forward difference i,")
  + diff_regs("PHASE_DIFF", 0x30, "Phase forward difference i,"),
    "Bank b of stream s. Bank 0 is active after reset.", directed=True)

BEAM_BANK = Block("Beam banks", "BEAM_", 0x2000, [("n", "beams", 0x100), ("b", "banks", 0x80)], [
    Reg("CTRL", 0x00, "RW", "Beam control", [
        Field("role", 1, 0, 0, "0 off, 1 head, 2 middle, 3 tail"),
        Field("dir", 2, 2, 0, "Ring direction, 0 east, 1 west"),
        Field("out_fmt", 3, 3, 0, "Output format, 0 for 8+8, 1 for 4+4"),
    ]),
    Reg("EPOCH", 0x04, "RW", "Configuration epoch", [Field("epoch", 15, 0, 0, "Epoch")]),
    Reg("LAUNCH_DELAY", 0x08, "RW", "Launch delay in samples",
        [Field("delay", 15, 0, 0, "Launch delay, at most the limit of DEADLINE")], directed=True),
    Reg("DEADLINE", 0x0C, "RW", "Deadline in samples",
        [Field("deadline", 15, 0, lambda b: min(DEADLINE_RESET, delay_limit(b)),
               "Deadline, at most min(15,000, 16 SkewRows - 2,740, 6 Nmax - 2,228). "
               "It resets to the limit where that is below 12,000",
               reset_text="12000, or the limit where that is lower")], directed=True),
    Reg("PHASE_STEP", 0x10, "RW", "Channel phase step for stream i at N = 8,192",
        one("step", 0, "Phase step"), ("i", "streams", 8)),
    Reg("PHASE", 0x14, "RW", "Phase of kept channel 0 for stream i",
        one("phase", 0, "Phase"), ("i", "streams", 8)),
], "Bank b of beam n. Bank 0 is active after reset. Present when BeamEnable is set. Index i is a stream "
    "below NumStreams, and the words of other streams are not mapped.", directed=True)

BLOCKS = [GLOBAL, NODE_COUNTERS, STREAM_COUNTERS, STREAM_RING_COUNTERS, SPEC_COUNTERS, TABLE,
          RAM_COUNTERS, STREAM_INGEST_COUNTERS, LINK_COUNTERS, STREAM, STREAM_BANK, BEAM_BANK]


def counts(build):
    return {
        "streams": build["streams"],
        "banks": 2,
        "beams": NUM_BEAMS if build["beams"] else 0,
        "groups": NUM_RAM_GROUPS,
        "links": NUM_LINKS if build["beams"] else 0,
        "ring_streams": build["streams"] if build["beams"] else 0,
        "spec_streams": build["streams"] if build["spectrometer"] else 0,
    }


def expand(build):
    """Every register of a build as (address, name, reg)."""
    sizes = counts(build)
    rows = []
    for block in BLOCKS:
        ranges = [[]]
        for var, size, stride in block.indices:
            ranges = [r + [(var, k, stride)] for r in ranges for k in range(sizes[size])]
        for combo in ranges:
            base = block.base + sum(k * stride for _, k, stride in combo)
            label = "".join(f"[{k}]" for _, k, _ in combo)
            for reg in block.regs:
                if reg.when and not build[reg.when]:
                    continue
                inner = [(None, 0)]
                if reg.index:
                    var, size, stride = reg.index
                    number = sizes[size] if isinstance(size, str) else size
                    inner = [(k, stride) for k in range(number)]
                for k, stride in inner:
                    suffix = "" if k is None else f"[{k}]"
                    rows.append((base + reg.offset + (0 if k is None else k * stride),
                                 block.prefix + reg.name + label + suffix, reg, block.directed))
    rows.sort(key=lambda row: row[0])
    return rows


def hex32(value):
    return f"0x{value:08X}"


def macro(block, reg):
    args = [var for var, _, _ in block.indices] + ([reg.index[0]] if reg.index else [])
    name = "EBC_" + block.prefix + reg.name
    terms = [f"0x{block.base + reg.offset:04X}u"]
    terms += [f"0x{stride:X}u * ({var})" for var, _, stride in block.indices]
    if reg.index:
        terms.append(f"0x{reg.index[2]:X}u * ({reg.index[0]})")
    if args:
        return f"#define {name}({', '.join(args)}) ({' + '.join(terms)})"
    return f"#define {name} {terms[0]}"


def header():
    build = DEFAULT_BUILD
    out = [
        "/* Eburonia-BC registers */",
        "/* Generated by scripts/gen_regs.py. Do not edit. */",
        "",
        "#ifndef EBC_REGS_H",
        "#define EBC_REGS_H",
        "",
        f"#define EBC_ID_VALUE 0x{ID_VALUE:08X}u",
        f"#define EBC_NUM_BEAMS {NUM_BEAMS}u",
        f"#define EBC_NUM_RAM_GROUPS {NUM_RAM_GROUPS}u",
        "#define EBC_PLAYOUT_MAX 48u",
        "",
        "#define EBC_TBL_GAIN 0u",
        "#define EBC_TBL_RESAMPLER_COEF 1u",
        "#define EBC_TBL_PROTOTYPE 2u",
        "#define EBC_TBL_BEAM 3u",
        "",
        f"#define EBC_NUM_LINKS {NUM_LINKS}u",
        f"#define EBC_ARM_GUARD {ARM_GUARD}u",
        f"#define EBC_CANCEL_MARGIN {CANCEL_MARGIN}u",
        f"#define EBC_TABLE_TIMEOUT {TABLE_TIMEOUT}u",
        "#define EBC_PLAYOUT_MIN 2u",
        "",
        "/* ARM_RESULT reason codes */",
    ] + [f"#define EBC_ARM_REASON_{name} {code}u" for code, (name, _) in enumerate(ARM_REASONS)] + [""]
    for block in BLOCKS:
        out.append(f"/* {block.name} */")
        for reg in block.regs:
            name = "EBC_" + block.prefix + reg.name
            out.append(macro(block, reg))
            out.append(f"#define {name}_RESET 0x{reg.reset(build):08X}u")
            if len(reg.fields) > 1 or reg.fields[0].mask() != 0xFFFFFFFF:
                for field in reg.fields:
                    field_name = f"{name}_{field.name.upper()}"
                    out.append(f"#define {field_name}_SHIFT {field.lsb}u")
                    out.append(f"#define {field_name}_MASK 0x{field.mask():08X}u")
        out.append("")
    out.append("#endif")
    return "\n".join(out) + "\n"


def table(rows, header_row):
    out = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header_row] + rows:
        for k, cell in enumerate(row):
            out.append(("   * - " if k == 0 else "     - ") + str(cell) if cell != "" else
                       ("   * -" if k == 0 else "     -"))
    out.append("")
    return out


def address_text(block, reg):
    text = f"0x{block.base + reg.offset:04X}"
    for var, _, stride in block.indices:
        text += f" + 0x{stride:X} {var}"
    if reg.index:
        text += f" + 0x{reg.index[2]:X} {reg.index[0]}"
    return text


def reset_text(reg):
    if any(callable(field.reset) for field in reg.fields):
        return f"{hex32(reg.reset(DEFAULT_BUILD))} (default build)"
    return hex32(reg.reset(DEFAULT_BUILD))


def bits_text(field):
    return str(field.msb) if field.msb == field.lsb else f"{field.msb}:{field.lsb}"


def field_reset(field):
    if field.reset_text:
        return field.reset_text
    if callable(field.reset):
        return field.text
    return str(field.reset)


def doc():
    out = [
        ".. Generated by scripts/gen_regs.py. Do not edit.",
        "",
    ]
    for block in BLOCKS:
        out += [block.name, "~" * len(block.name), "", block.text, ""]
        rows = [[address_text(block, reg), reg.name, reg.access, reset_text(reg), reg.text]
                for reg in block.regs]
        out += table(rows, ["Address", "Register", "Access", "Reset", "Description"])
        fields = []
        for reg in block.regs:
            if len(reg.fields) == 1 and reg.fields[0].mask() == 0xFFFFFFFF:
                continue
            for field in reg.fields:
                fields.append([reg.name, bits_text(field), field.name, field_reset(field), field.text])
        if fields:
            out += table(fields, ["Register", "Bits", "Field", "Reset", "Meaning"])
    out.append("Reason codes in ARM_RESULT.reason. When several apply, the lowest nonzero code is given.")
    out.append("")
    out += table([[code, name, text] for code, (name, text) in enumerate(ARM_REASONS)],
                  ["Code", "Name", "Meaning"])
    out.append("RAM groups, as numbered in ECC_INJECT, ECC_CAPTURE and the RAM error counters:")
    out.append("")
    out += table([[k, name, instance] for k, (name, instance) in enumerate(RAM_GROUPS)],
                 ["Group", "RAM", "ECC_CAPTURE.instance"])
    return "\n".join(out).rstrip("\n") + "\n"


def tb_table(build):
    out = [f"# Generated by scripts/gen_regs.py for streams={build['streams']} "
           f"max_log2n={build['max_log2n']} beams={build['beams']} spectrometer={build['spectrometer']} "
           f"skew_rows={build['skew_rows']}"]
    for address, name, reg, directed in expand(build):
        out.append(f"{address:08x} {reg.access} {reg.reset(build):08x} {reg.mask():08x} "
                   f"{int(reg.directed or directed)} {name}")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true", help="compare the committed files")
    parser.add_argument("--tb-table", type=pathlib.Path, help="write the testbench table")
    parser.add_argument("--streams", type=int, default=DEFAULT_BUILD["streams"])
    parser.add_argument("--max-log2n", type=int, default=DEFAULT_BUILD["max_log2n"])
    parser.add_argument("--beams", type=int, default=DEFAULT_BUILD["beams"])
    parser.add_argument("--spectrometer", type=int, default=DEFAULT_BUILD["spectrometer"])
    parser.add_argument("--skew-rows", type=int, default=DEFAULT_BUILD["skew_rows"])
    args = parser.parse_args()

    if args.tb_table:
        build = {"streams": args.streams, "max_log2n": args.max_log2n,
                 "beams": args.beams, "spectrometer": args.spectrometer, "skew_rows": args.skew_rows}
        args.tb_table.parent.mkdir(parents=True, exist_ok=True)
        args.tb_table.write_text(tb_table(build))
        print(f"gen_regs: wrote {args.tb_table} ({len(expand(build))} registers)")
        return 0

    outputs = {HEADER: header(), DOC: doc()}
    if args.check:
        stale = [path for path, text in outputs.items()
                 if not path.exists() or path.read_text() != text]
        for path in stale:
            print(f"gen_regs: {path.relative_to(ROOT)} is out of date")
        return 1 if stale else 0
    for path, text in outputs.items():
        path.write_text(text)
        print(f"gen_regs: wrote {path.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
