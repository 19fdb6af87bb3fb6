# ============================================================================
# cist_fault_mgr.sby : pass map recording proofs
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode bmc
reach: depth 100

[engines]
prove: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang cist_pkg.sv cist_verdict_if.sv cist_fm_if.sv cist_log_if.sv cist_fifo.sv cist_ram_1rw.sv fakeram_256x64.sv cist_fault_mgr_map.sv cist_fault_mgr.sv cist_fault_mgr_fv.sv --top cist_fault_mgr_fv
reach: read_slang cist_pkg.sv cist_verdict_if.sv cist_fm_if.sv cist_log_if.sv cist_fifo.sv cist_ram_1rw.sv fakeram_256x64.sv cist_fault_mgr_map.sv cist_fault_mgr.sv cist_fault_mgr_fv.sv --top cist_fault_mgr_fv -G REACH=1
prep -top cist_fault_mgr_fv

[files]
prove: rtl/pkg/cist_pkg.sv
rtl/if/cist_verdict_if.sv
rtl/if/cist_fm_if.sv
rtl/if/cist_log_if.sv
rtl/common/cist_fifo.sv
rtl/common/cist_ram_1rw.sv
formal/fault_mgr/fakeram_256x64.sv
rtl/global/cist_fault_mgr_map.sv
rtl/global/cist_fault_mgr.sv
formal/fault_mgr/cist_fault_mgr_fv.sv

# ============================================================================
# Reduced library for the bounded search
# ============================================================================

# The search runs on a copy of the shared package with LIB_ENTRIES at 16
# instead of 256, made here from the package itself so that nothing else in
# it can drift. The manager RTL is read unchanged.
#
# The library size sets only the length of the map clears (one row per cycle
# up to LIB_ENTRIES - 1), the width of the snippet fields and the number of
# retry queue flags. A verdict reads, updates and writes back the one row of its
# snippet, and the epoch open, close and swap do not look at the entry count
# beyond the clear. The recording path is therefore the same at 16 entries,
# and the trace that breaks a_no_second_pass is a run of the real manager with
# a shorter library. At 16 entries the map is the flop array of the RAM
# wrapper rather than the one-row macro model, so every row holds real data.
--pycode-begin--
if task == "reach":
    import re
    with open("rtl/pkg/cist_pkg.sv") as package:
        text, count = re.subn(r"(localparam int LIB_ENTRIES\s*=\s*)256;", r"\g<1>16;", package.read())
    if count != 1:
        raise SystemExit("LIB_ENTRIES = 256 not found in the package")
    output("[file cist_pkg.sv]")
    for line in text.splitlines():
        output(line)
--pycode-end--
