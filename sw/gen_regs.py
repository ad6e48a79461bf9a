#!/usr/bin/env python3

import argparse
from pathlib import Path

# CONTROL AND STATUS
# (offset, name, access, summary, [(field, msb, lsb, access, reset, description)])
CONTROL = [
    (0x000, "ID", "RO", "Block identifier",
     [("VALUE", 31, 0, "RO", 0x41504431, "Reads 0x41504431")]),
    (0x004, "CTRL", "RW", "Enable, soft reset, snapshot and counter clear",
     [("ENABLE", 0, 0, "RW", 0, "Receiver enable. Clearing it returns the supervisor to IDLE."),
      ("SOFT_RESET", 1, 1, "W1S", 0,
       "Writing 1 starts a soft reset. Reads 1 while the chain is held and in the cycle after."),
      ("SNAPSHOT", 2, 2, "W1S", 0, "Writing 1 latches the unit status snapshot. Reads 0."),
      ("COUNT_CLEAR", 3, 3, "W1S", 0, "Writing 1 clears the counters. Reads 0.")]),
    (0x008, "APPLY", "WO", "Copies the shadow set to the active set",
     [("GO", 0, 0, "WO", 0, "Writing 1 applies. Reads 0.")]),
    (0x00C, "IRQ_STATUS", "W1C", "Sticky interrupt causes", []),
    (0x010, "IRQ_ENABLE", "RW", "Interrupt cause enables", []),
    (0x014, "RX_STATE", "RO", "Receive state and flags",
     [("STATE", 3, 0, "RO", 0, "Supervisor state (doc/supervisor.rst, States)"),
      ("NO_TRANSITION", 4, 4, "RO", 0, "Sticky supervisor flag, SYMBOL_SYNC timed out"),
      ("CHAIN_RESET", 8, 8, "RO", 1, "The receive chain is in reset, or left it in the previous cycle")]),
    (0x018, "RX_EVENTS", "RO", "Live unit levels",
     [("AGC_SETTLED", 0, 0, "RO", 0, "Front end settled"),
      ("PN_LOCK", 1, 1, "RO", 0, "PN hold-in lock"),
      ("CODE_SETTLED", 2, 2, "RO", 0, "Code loop settled"),
      ("TIMING_SETTLED", 3, 3, "RO", 0, "Half-symbol timing settled"),
      ("NO_TRANSITION", 4, 4, "RO", 0, "No data transitions seen"),
      ("CARRIER_PRELOCK", 5, 5, "RO", 0, "Preliminary carrier lock"),
      ("CARRIER_LOCK", 6, 6, "RO", 0, "Verified carrier lock"),
      ("CARRIER_SETTLED", 7, 7, "RO", 0, "Carrier tracking settled"),
      ("SYMBOL_LOCK", 8, 8, "RO", 0, "Symbol lock"),
      ("AMBIGUITY_RESOLVED", 9, 9, "RO", 0, "Half-symbol ambiguity resolved")]),
    (0x01C, "FIFO_STATUS", "RO", "Soft-symbol FIFO",
     [("LEVEL", 4, 0, "RO", 0, "Symbols held, 0 to 16, including the one on offer"),
      ("OFFERED", 8, 8, "RO", 0, "axis_tvalid")]),
    (0x020, "SYMBOL_COUNT", "RO", "Symbols written to the FIFO, saturating",
     [("VALUE", 31, 0, "RO", 0, "")]),
    (0x024, "OVERFLOW_COUNT", "RO", "Symbols dropped on overflow, saturating",
     [("VALUE", 31, 0, "RO", 0, "")]),
    (0x028, "DROPOUT_COUNT", "RO", "Supervisor dropouts and timeouts, saturating",
     [("DROPOUTS", 15, 0, "RO", 0, ""),
      ("TIMEOUTS", 31, 16, "RO", 0, "")]),
]

IRQ_CAUSES = [
    ("PN_LOCK", "PN hold-in lock rises or falls"),
    ("CARRIER_LOCK", "Verified carrier lock rises or falls"),
    ("SYMBOL_LOCK", "Symbol lock rises or falls"),
    ("DATA_VALID", "The supervisor enters or leaves DATA_VALID"),
    ("DROPOUT", "The supervisor declares a dropout"),
    ("TIMEOUT", "A waiting state times out"),
    ("NO_TRANSITION", "RX_STATE.NO_TRANSITION rises"),
    ("OVERFLOW", "A symbol is dropped because the FIFO is full"),
    ("APPLY_ERROR", "An apply is refused"),
    ("SEARCH_WRAP", "The search passes the last block of the last bin and restarts at bin 0"),
    ("TICK", "The synchronized tick input rises and the snapshot with the telemetry is latched"),
]

# UNIT STATUS SNAPSHOT
# (offset, name, [(field, msb, lsb, description)], unit document)
STATUS = [
    (0x040, "FE_STATUS", [("LEVEL", 15, 0, "AGC level"), ("VGA_GAIN", 23, 16, "VGA gain word")], "frontend"),
    (0x044, "FE_DIGITAL_GAIN", [("VALUE", 15, 0, "Digital gain")], "frontend"),
    (0x048, "CG_CHIP", [("VALUE", 19, 0, "Prompt chip index")], "codegen"),
    (0x04C, "CG_RATE_LO", [("VALUE", 31, 0, "Code rate offset bits 31:0")], "codegen"),
    (0x050, "CG_RATE_HI", [("VALUE", 3, 0, "Code rate offset bits 35:32")], "codegen"),
    (0x054, "ACQ_PEAK_INDEX", [("INDEX", 11, 0, "Peak hypothesis"), ("BIN", 21, 16, "Code-rate bin")], "acq"),
    (0x058, "ACQ_PEAK_ENERGY", [("VALUE", 31, 0, "Peak energy")], "acq"),
    (0x05C, "ACQ_NOISE_FLOOR", [("VALUE", 31, 0, "Noise-floor estimate")], "acq"),
    (0x060, "ACQ_THRESHOLD", [("VALUE", 31, 0, "Detection threshold")], "acq"),
    (0x064, "ACQ_CROSS_COUNT", [("VALUE", 12, 0, "Cells over the threshold")], "acq"),
    (0x068, "ACQ_COUNTS", [("DWELLS", 15, 0, "Dwells"), ("DETECTIONS", 31, 16, "Detections")], "acq"),
    (0x06C, "DLL_DISCRIMINATOR", [("VALUE", 15, 0, "Discriminator output")], "dll"),
    (0x070, "DLL_INTEGRATOR_LO", [("VALUE", 31, 0, "Loop integrator bits 31:0")], "dll"),
    (0x074, "DLL_INTEGRATOR_HI", [("VALUE", 3, 0, "Loop integrator bits 35:32")], "dll"),
    (0x078, "CR_DOPPLER", [("VALUE", 31, 0, "Carrier Doppler word")], "carrier"),
    (0x07C, "CR_LOCK", [("METRIC", 15, 0, "Lock metric"), ("FALSELOCK_COUNT", 23, 16, "False-lock count")], "carrier"),
    (0x080, "CR_ARM_GAIN", [("VALUE", 15, 0, "Arm gain")], "carrier"),
    (0x084, "SS_GAIN", [("GAIN", 15, 0, "Amplitude gain"), ("LOCK_METRIC", 31, 16, "Lock metric")], "symsync"),
    (0x088, "SS_TIMING", [("ERROR", 15, 0, "Averaged timing error")], "symsync"),
    (0x08C, "SS_TRANSITIONS", [("EVEN", 11, 0, "Transitions after even half-symbols"),
                               ("ODD", 27, 16, "Transitions after odd half-symbols"),
                               ("MID_PARITY", 31, 31, "Parity of first halves")], "symsync"),
    (0x090, "TLM_RATIO", [("CN0", 15, 0, "C/N0, dB-Hz, signed Q8.8"), ("ESN0", 31, 16, "Es/N0, dB, signed Q8.8")],
     "interface"),
    (0x094, "TLM_DOPPLER", [("VALUE", 31, 0, "Carrier Doppler, Hz, signed Q28.4")], "interface"),
    (0x098, "TLM_CODE_PHASE", [("PHASE", 20, 0, "Prompt half-chip index"),
                               ("VALID", 31, 31, "Carrier lock at the last estimate")], "interface"),
    (0x09C, "ACQ_RESTARTS", [("COUNT", 15, 0, "Search restarts, saturating")], "acq"),
]

# CONFIGURATION
# (offset, name, [(field, msb, lsb, reset, class)], unit document)
CONFIG = [
    (0x100, "FE_IF_WORD", [("if_word", 31, 0, 0x3D70A3D7, "R")], "frontend"),
    (0x104, "FE_AGC", [("agc_ref", 15, 0, 640, "R"), ("agc_shift", 19, 16, 2, "R")], "frontend"),
    (0x108, "FE_VGA", [("vga_init", 7, 0, 128, "R"), ("vga_freeze", 8, 8, 0, "R")], "frontend"),
    (0x10C, "FE_SETTLE", [("settle_len", 15, 0, 2048, "R")], "frontend"),

    (0x140, "CG_CHIP_RATE_LO", [("chip_rate_lo", 31, 0, 0xAF3A14CF, "S")], "codegen"),
    (0x144, "CG_CHIP_RATE_HI", [("chip_rate_hi", 15, 0, 0x4BB1, "S")], "codegen"),
    (0x148, "CG_LFSR1_TAPS", [("lfsr1_taps", 19, 0, 0x00204, "S")], "codegen"),
    (0x14C, "CG_LFSR1_INIT", [("lfsr1_init", 19, 0, 0x003FF, "S")], "codegen"),
    (0x150, "CG_LFSR2_TAPS", [("lfsr2_taps", 19, 0, 0x003A6, "S")], "codegen"),
    (0x154, "CG_LFSR2_INIT", [("lfsr2_init", 19, 0, 0x003FF, "S")], "codegen"),
    (0x158, "CG_CODE", [("lfsr1_len", 4, 0, 9, "S"), ("lfsr2_len", 12, 8, 9, "S"),
                        ("gold", 16, 16, 1, "S")], "codegen"),
    (0x15C, "CG_PERIOD", [("period", 19, 0, 1023, "S")], "codegen"),

    (0x180, "ACQ_SEGMENT", [("seg_len", 6, 0, 48, "S"), ("dwell_len", 31, 16, 15000, "S")], "acq"),
    (0x184, "ACQ_VERIFY", [("verify_a", 3, 0, 2, "S"), ("verify_b", 7, 4, 3, "S"),
                           ("holdin_misses", 23, 16, 2, "R")], "acq"),
    (0x188, "ACQ_SHIFT", [("energy_shift", 4, 0, 0, "R"), ("input_shift", 11, 8, 7, "R"),
                          ("floor_shift", 19, 16, 3, "R")], "acq"),
    (0x18C, "ACQ_THRESH_MULT", [("thresh_mult", 23, 0, 67929, "R")], "acq"),
    (0x190, "ACQ_BIN_STEP_LO", [("bin_step_lo", 31, 0, 378302369, "R")], "acq"),
    (0x194, "ACQ_BIN_STEP_HI", [("bin_step_hi", 3, 0, 0, "R")], "acq"),
    (0x198, "ACQ_BINS", [("bin_count", 5, 0, 13, "R"), ("code_blocks", 17, 8, 1, "S")], "acq"),
    (0x19C, "ACQ_HOLDIN", [("holdin_mult", 15, 0, 254, "R"), ("holdin_shift", 19, 16, 10, "R")], "acq"),

    (0x1C0, "DLL_GAIN", [("pull_kp_shift", 4, 0, 29, "R"), ("pull_wide", 6, 5, 3, "R"),
                         ("pull_ki_shift", 12, 8, 15, "R"),
                         ("track_kp_shift", 20, 16, 26, "R"), ("track_ki_shift", 28, 24, 8, "R")], "dll"),
    (0x1C4, "DLL_SETTLE", [("settle_len", 7, 0, 64, "R"), ("settle_thresh", 31, 16, 4096, "R")], "dll"),
    (0x1C8, "DLL_AID_RATIO", [("aid_ratio", 23, 0, 787411, "R")], "dll"),
    (0x1CC, "DLL_CORR_SHIFT", [("corr_shift", 3, 0, 0, "R")], "dll"),

    (0x200, "CR_SWEEP_LOW", [("sweep_low", 31, 0, 0xFFF4341A, "R")], "carrier"),
    (0x204, "CR_SWEEP_HIGH", [("sweep_high", 31, 0, 0x000BCBE6, "R")], "carrier"),
    (0x208, "CR_SWEEP_STEP", [("sweep_step", 23, 0, 916, "R")], "carrier"),
    (0x20C, "CR_PULL_K1", [("pull_k1", 15, 0, 60592, "R"), ("pull_k1_shift", 21, 16, 9, "R")], "carrier"),
    (0x210, "CR_PULL_K2", [("pull_k2", 15, 0, 35907, "R"), ("pull_k2_shift", 21, 16, 16, "R")], "carrier"),
    (0x214, "CR_TRACK_K1", [("track_k1", 15, 0, 46342, "R"), ("track_k1_shift", 21, 16, 10, "R")], "carrier"),
    (0x218, "CR_TRACK_K2", [("track_k2", 15, 0, 32089, "R"), ("track_k2_shift", 21, 16, 20, "R")], "carrier"),
    (0x21C, "CR_TRACK_K3", [("track_k3", 15, 0, 44071, "R"), ("track_k3_shift", 21, 16, 30, "R")], "carrier"),
    (0x220, "CR_ARM", [("arm_ref", 15, 0, 8192, "R"), ("arm_shift", 20, 16, 3, "R")], "carrier"),
    (0x224, "CR_COHERENT", [("coh_ref", 15, 0, 1109, "R"), ("agc_fast_shift", 20, 16, 8, "R"),
                            ("agc_slow_shift", 28, 24, 11, "R")], "carrier"),
    (0x228, "CR_LOCK_LEN", [("prelock_len", 11, 0, 1024, "R"), ("verify_len", 31, 16, 8192, "R")], "carrier"),
    (0x22C, "CR_LOCK_FRAC", [("prelock_frac", 7, 0, 18, "R"), ("lock_frac", 15, 8, 13, "R"),
                             ("falselock_frac", 23, 16, 64, "R")], "carrier"),
    (0x230, "CR_SETTLE", [("settle_len", 15, 0, 4096, "R"), ("skip_len", 31, 16, 7200, "R")], "carrier"),

    (0x240, "SS_HSYM_RATE", [("hsym_rate", 31, 0, 0x054EF45A, "S")], "symsync"),
    (0x244, "SS_LOOP_GAIN", [("timing_kp_shift", 4, 0, 16, "R"), ("timing_ki_shift", 12, 8, 30, "R"),
                        ("dttl_kp_shift", 20, 16, 8, "R"), ("dttl_ki_shift", 28, 24, 23, "R")], "symsync"),
    (0x248, "SS_DTTL", [("dttl_window", 1, 0, 2, "R"), ("arm_shift", 11, 8, 4, "R")], "symsync"),
    (0x24C, "SS_SETTLE", [("settle_len", 15, 0, 16384, "R"), ("settle_thresh", 31, 16, 1604, "R")], "symsync"),
    (0x250, "SS_SCAN", [("scan_len", 11, 0, 1024, "R"), ("notrans_len", 31, 16, 16384, "R")], "symsync"),
    (0x254, "SS_LOCK", [("lock_thresh", 15, 0, 3, "R"), ("lock_shift", 19, 16, 10, "R")], "symsync"),
    (0x258, "SS_AMBIGUITY", [("ambig_len", 11, 0, 2560, "R"), ("ambig_margin", 23, 16, 175, "R")], "symsync"),
    (0x25C, "SS_AMPLITUDE", [("amp_ref", 7, 0, 16, "R"), ("amp_shift", 11, 8, 3, "R")], "symsync"),

    (0x280, "SUP_TIMEOUT0", [("timeout_agc", 15, 0, 64, "R"), ("timeout_pullin", 31, 16, 2543, "R")], "supervisor"),
    (0x284, "SUP_TIMEOUT1", [("timeout_sweep", 15, 0, 15259, "R"), ("timeout_cverify", 31, 16, 256, "R")], "supervisor"),
    (0x288, "SUP_TIMEOUT2", [("timeout_ctrack", 15, 0, 512, "R"), ("timeout_symsync", 31, 16, 1024, "R")], "supervisor"),
    (0x28C, "SUP_DROPOUT", [("eval_len", 15, 0, 432, "R"), ("dropout_count", 23, 16, 4, "R")], "supervisor"),
    (0x290, "SUP_REACQ", [("reacq_enable", 0, 0, 0, "R"), ("reacq_window", 15, 8, 4, "R"),
                          ("timeout_reacq", 31, 16, 1024, "R")], "supervisor"),
]

# APPLY LIMITS
# (field, registers, minimum, maximum, reason); an apply with a shadow value outside is refused
LIMITS = [
    ("agc_ref", "FE_AGC", 16, 1000, "Above 1000 the front-end output clips noise, below 16 the AGC may never settle"),
    ("agc_shift", "FE_AGC", 1, 15, "0 makes the gain loop ring"),
    ("chip_rate", "CG_CHIP_RATE_LO, CG_CHIP_RATE_HI", 0x0C49BA5E353F, 0x7AE147AE147B,
     "0.5 to 5 Mchip/s, at least four samples per chip"),
    ("hsym_rate", "SS_HSYM_RATE", 1 << 20, 1 << 28, "Range of the symbol timing NCO"),
    ("sweep_step", "CR_SWEEP_STEP", 1, (1 << 24) - 1, "0 never moves the sweep"),
]

ACTIVE_OFFSET = 0x400
SECTION = {"frontend": "Configuration and status", "codegen": "Configuration",
           "acq": "Configuration", "dll": "Configuration", "carrier": "Configuration",
           "symsync": "Fixed-point formats", "supervisor": "Configuration"}


def mask(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def define(name, value):
    return f"#define {name} ".ljust(48) + value


def header():
    lines = ["/* Generated by sw/gen_regs.py from its register table. Edit the table, not this file. */",
             "#ifndef APD_REGS_H", "#define APD_REGS_H", "",
             "#include <stdint.h>", "",
             "/* Field access, e.g. APD_GET(value, APD_FE_AGC_AGC_REF) */",
             "#define APD_GET(reg, field) (((uint32_t)(reg) & field##_MASK) >> field##_SHIFT)",
             "#define APD_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)", "",
             define("APD_ACTIVE_OFFSET", "0x400u"),
             define("APD_FIFO_DEPTH", "16u"),
             define("APD_SOFT_RESET_CYCLES", "16u"), ""]

    lines.append("/* CONTROL AND STATUS */")
    for offset, name, _, _, fields in CONTROL:
        lines.append(define(f"APD_{name}", f"0x{offset:03X}u"))
        for field, msb, lsb, _, reset, _ in fields:
            lines.append(define(f"APD_{name}_{field}_SHIFT", f"{lsb}"))
            lines.append(define(f"APD_{name}_{field}_MASK", f"0x{mask(msb, lsb):08X}u"))
    lines.append("")
    for bit, (cause, _) in enumerate(IRQ_CAUSES):
        lines.append(define(f"APD_IRQ_{cause}", f"(1u << {bit})"))
    lines.append(define("APD_IRQ_ALL", f"0x{(1 << len(IRQ_CAUSES)) - 1:03X}u"))
    lines.append("")

    states = ["IDLE", "AGC_SETTLE", "PN_SEARCH", "PN_VERIFY", "CODE_PULLIN", "CARRIER_SWEEP",
              "CARRIER_VERIFY", "CARRIER_TRACK", "SYMBOL_SYNC", "DATA_VALID"]
    lines.append("enum apd_rx_state {")
    lines += [f"  APD_STATE_{state} = {code}," for code, state in enumerate(states)]
    lines += ["};", ""]

    lines.append("/* UNIT STATUS SNAPSHOT */")
    for offset, name, fields, _ in STATUS:
        lines.append(define(f"APD_{name}", f"0x{offset:03X}u"))
        for field, msb, lsb, _ in fields:
            lines.append(define(f"APD_{name}_{field}_SHIFT", f"{lsb}"))
            lines.append(define(f"APD_{name}_{field}_MASK", f"0x{mask(msb, lsb):08X}u"))
    lines.append("")

    lines.append("/* CONFIGURATION, SHADOW SET (active set at + APD_ACTIVE_OFFSET) */")
    for offset, name, fields, _ in CONFIG:
        reset = sum(value << lsb for _, _, lsb, value, _ in fields)
        writable = sum(mask(msb, lsb) for _, msb, lsb, _, _ in fields)
        structural = sum(mask(msb, lsb) for _, msb, lsb, _, kind in fields if kind == "S")
        lines.append(define(f"APD_{name}", f"0x{offset:03X}u"))
        lines.append(define(f"APD_{name}_RESET", f"0x{reset:08X}u"))
        lines.append(define(f"APD_{name}_WRITABLE", f"0x{writable:08X}u"))
        lines.append(define(f"APD_{name}_STRUCTURAL", f"0x{structural:08X}u"))
        for field, msb, lsb, _, _ in fields:
            lines.append(define(f"APD_{name}_{field.upper()}_SHIFT", f"{lsb}"))
            lines.append(define(f"APD_{name}_{field.upper()}_MASK", f"0x{mask(msb, lsb):08X}u"))
    lines.append("")

    lines.append("/* APPLY LIMITS (also refused: sweep_low >= sweep_high, signed) */")
    for field, _, low, high, _ in LIMITS:
        lines.append(define(f"APD_LIMIT_{field.upper()}_MIN", f"0x{low:X}ull"))
        lines.append(define(f"APD_LIMIT_{field.upper()}_MAX", f"0x{high:X}ull"))
    lines.append("")

    lines.append("/* Every configuration register, for loops over the map */")
    lines.append("#define APD_CONFIG_REGISTERS(X) \\")
    lines += [f"  X(APD_{name}) \\" for _, name, _, _ in CONFIG]
    lines.append("")
    lines.append("/* Every configuration field as (register, unit, field, shift, width) */")
    lines.append("#define APD_CONFIG_FIELDS(X) \\")
    for _, name, fields, unit in CONFIG:
        for field, msb, lsb, _, _ in fields:
            lines.append(f"  X(APD_{name}, {unit}, {field}, {lsb}, {msb - lsb + 1}) \\")
    lines.append("")
    lines.append("/* Every status snapshot register */")
    lines.append("#define APD_STATUS_REGISTERS(X) \\")
    lines += [f"  X(APD_{name}) \\" for _, name, _, _ in STATUS]
    lines += ["", "#endif", ""]
    return "\n".join(lines)


def bits(msb, lsb):
    return f"{msb}" if msb == lsb else f"{msb}:{lsb}"


def table(title, columns, widths, rows):
    out = [f".. list-table:: {title}", "   :header-rows: 1",
           "   :widths: " + " ".join(str(width) for width in widths), ""]
    for row in [columns] + rows:
        out.append(f"   * - {row[0]}")
        out += [f"     - {cell}" if cell != "" else "     -" for cell in row[1:]]
    return out + [""]


def document():
    out = [".. Generated by sw/gen_regs.py from its register table. Edit the table, not this file.", ""]
    rows = []
    for offset, name, access, summary, fields in CONTROL:
        rows.append([f"0x{offset:03X}", f"``{name}``", "", access, "", summary])
        for field, msb, lsb, field_access, reset, text in fields:
            if field == "VALUE" and len(fields) == 1:
                continue
            rows.append(["", "", bits(msb, lsb), field_access, f"{reset}", f"``{field}``. {text}".strip()])
    out += table("Control and status", ["Address", "Register", "Bits", "Access", "Reset", "Contents"],
                 [8, 18, 7, 7, 7, 53], rows)

    rows = [[f"{bit}", f"``{cause}``", text] for bit, (cause, text) in enumerate(IRQ_CAUSES)]
    out += table("Interrupt causes (IRQ_STATUS and IRQ_ENABLE)", ["Bit", "Cause", "Set when"],
                 [8, 22, 70], rows)

    rows = []
    for offset, name, fields, unit in STATUS:
        text = ", ".join(f"{bits(msb, lsb)} {description}" for _, msb, lsb, description in fields)
        rows.append([f"0x{offset:03X}", f"``{name}``", text, f"doc/{unit}.rst"])
    out += table("Unit status snapshot (RO)", ["Address", "Register", "Fields", "Meaning"],
                 [8, 22, 50, 20], rows)

    rows = []
    for offset, name, fields, unit in CONFIG:
        first = True
        for field, msb, lsb, reset, kind in fields:
            reset_text = f"0x{reset:X}" if reset > 9 else f"{reset}"
            rows.append([f"0x{offset:03X}" if first else "", f"``{name}``" if first else "",
                         bits(msb, lsb), f"``{field}``", reset_text, kind,
                         f"doc/{unit}.rst, {SECTION[unit]}" if first else ""])
            first = False
    out += table("Configuration fields (shadow set RW, active set RO at + 0x400)",
                 ["Address", "Register", "Bits", "Field", "Reset", "Class", "Format"],
                 [8, 18, 7, 18, 12, 6, 31], rows)

    rows = [[f"``{field}``", registers, f"0x{low:X}" if low >= 1 << 20 else f"{low}",
             f"0x{high:X}" if high >= 1 << 20 else f"{high}", reason]
            for field, registers, low, high, reason in LIMITS]
    rows.append(["``sweep_low``, ``sweep_high``", "CR_SWEEP_LOW, CR_SWEEP_HIGH", "", "",
                 "``sweep_low`` must be below ``sweep_high`` (signed), or the sweep reverses on every update"])
    out += table("Apply limits (an apply with a shadow value outside is refused)",
                 ["Field", "Registers", "Minimum", "Maximum", "Reason"], [16, 22, 14, 14, 34], rows)
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description="Writes the C register header and the register tables.")
    parser.add_argument("--root", default=Path(__file__).resolve().parent.parent, type=Path)
    args = parser.parse_args()
    (args.root / "sw/include/apd_regs.h").write_text(header())
    (args.root / "doc/interface_registers.rst").write_text(document())


if __name__ == "__main__":
    main()
