#!/usr/bin/env python3
"""Deliberate test bugs for the datapath testbenches.

Each entry below plants one bug in a copy of an RTL file under the build folder and
names the testbench that must fail on it. The product files are never changed.
"""

import sys
from pathlib import Path

# name, RTL file, testbench, original text, planted bug
MUTANTS = [
    ("dec_round", "rtl/source/fme_decimator.sv", "tb_fme_source_fetch",
     "AccW'(8)", "AccW'(7)"),
    ("dec_fill", "rtl/source/fme_decimator.sv", "tb_fme_source_fetch",
     "HsumW'(2)) >> 2", "HsumW'(1)) >> 2"),
    ("col_clamp", "rtl/source/fme_source_fetch.sv", "tb_fme_source_fetch",
     "recv_clamped[sample] = recv_edge;", "recv_clamped[sample] = recv_samples[sample];"),
    ("row_clamp", "rtl/source/fme_source_fetch.sv", "tb_fme_source_fetch",
     "({1'b0, ana_row_q} >= entry_tag_q", "({1'b0, ana_row_q} > entry_tag_q"),
    ("me_latency", "rtl/source/fme_source_fetch.sv", "tb_fme_source_fetch",
     "assign sf_me_rd_samples = me_samples_q;", "assign sf_me_rd_samples = me_bank_data;"),
    ("notify_early", "rtl/writer/fme_record_writer.sv", "tb_fme_record_writer",
     "assign notify_valid = ctu_fifo_valid && (ctus_done_q != '0);",
     "assign notify_valid = ctu_fifo_valid;"),
    ("err_lost", "rtl/writer/fme_record_writer.sv", "tb_fme_record_writer",
     "rw_job_ctu_done_error <= ctu_err_q || burst_head_err;",
     "rw_job_ctu_done_error <= burst_head_err;"),
    ("record_len", "rtl/writer/fme_record_writer.sv", "tb_fme_record_writer",
     "assign in_record_final = (in_record_left <= 7'd15);",
     "assign in_record_final = (in_record_left < 7'd15);"),
    ("reads_17", "rtl/axi/fme_axi_manager.sv", "tb_fme_axi_manager",
     "(rd_outstanding_q != OutstandingFull)", "(rd_outstanding_q != OutstandingFull + 1'b1)"),
    ("rr_fixed", "rtl/axi/fme_axi_manager.sv", "tb_fme_axi_manager",
     "candidate = arb_last_grant_q + ClientW'(step);", "candidate = ClientW'(step);"),
]


def main():
    if sys.argv[1:2] == ["list"]:
        for name, _, test, _, _ in MUTANTS:
            print(name, test)
        return 0
    if len(sys.argv) != 5 or sys.argv[1] != "make":
        print("usage: mutate.py list | make NAME FILELIST BUILD_DIR", file=sys.stderr)
        return 2
    name, filelist, build = sys.argv[2], Path(sys.argv[3]), Path(sys.argv[4])
    entry = next((m for m in MUTANTS if m[0] == name), None)
    if entry is None:
        print(f"mutate: no mutant {name}", file=sys.stderr)
        return 2
    _, rtl, _, original, planted = entry
    text = Path(rtl).read_text()
    if text.count(original) != 1:
        print(f"mutate: {name}: original text found {text.count(original)} times in {rtl}", file=sys.stderr)
        return 1
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / Path(rtl).name
    copy.write_text(text.replace(original, planted))
    lines = [str(copy) if line.strip() == rtl else line for line in filelist.read_text().splitlines()]
    (folder / "files.f").write_text("\n".join(lines) + "\n")
    print(folder / "files.f")
    return 0


if __name__ == "__main__":
    sys.exit(main())
