#!/usr/bin/env python3
"""Proves named mutant rows of the CPD detector equivalent to the design with a SymbiYosys miter.

The detector is a pipeline without feedback, so once it has run for its
latency both copies hold state that depends on the inputs alone. A
k-induction proof of depth 8 therefore covers every input sequence.
"""
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
DESIGN = "rtl/carrier/sdm_cpd_detector.sv"
WORK = os.path.join(ROOT, "build", "tests", "cpd_mutant_proof")
SOURCES = ["rtl/common/sdm_pkg.sv", "rtl/carrier/sdm_carrier_pkg.sv", "rtl/carrier/sdm_cpd_rom.sv",
           DESIGN]

MITER = """module cpd_miter
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic signed [DATA_W-1:0] q_i,
    input logic signed [DATA_W-1:0] q_q,
    input mod_e modulation,
    input ring_weights_t weights
);

  logic [1:0] valid_out;
  logic [1:0] active_out;
  logic signed [PERR_W-1:0] err_out[2];
  logic [3:0] age = '0;

  sdm_cpd_detector u_design (
      .i_clk(clk), .i_rst_n(rst_n), .i_valid(valid), .i_q_i(q_i), .i_q_q(q_q),
      .i_mod(modulation), .i_weights(weights), .o_valid(valid_out[0]),
      .o_active(active_out[0]), .o_err(err_out[0]));

  sdm_cpd_detector_mutant u_mutant (
      .i_clk(clk), .i_rst_n(rst_n), .i_valid(valid), .i_q_i(q_i), .i_q_q(q_q),
      .i_mod(modulation), .i_weights(weights), .o_valid(valid_out[1]),
      .o_active(active_out[1]), .o_err(err_out[1]));

  always_ff @(posedge clk) begin
    if (age != 4'd15) age <= age + 4'd1;
  end

  always_comb begin
    if (age >= 4'd7) begin
      assert (valid_out[0] == valid_out[1]);
      assert (active_out[0] == active_out[1]);
      assert (err_out[0] == err_out[1]);
    end
  end

endmodule
"""


def rows(ids):
    found = {}
    with open(TABLE) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if fields[0] in ids:
                found[fields[0]] = fields
    return found


def prove(row):
    folder = os.path.join(WORK, row[0])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    if row[3] != DESIGN:
        return f"row {row[0]} names {row[3]}, not the CPD detector"
    with open(os.path.join(ROOT, DESIGN)) as handle:
        lines = handle.read().split("\n")
    matches = [index for index, text in enumerate(lines) if text.strip() == row[5]]
    if not matches:
        return f"row {row[0]}: line gone"
    number = min(matches, key=lambda index: abs(index - int(row[4]) + 1))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row[6]
    text = "\n".join(lines).replace("module sdm_cpd_detector", "module sdm_cpd_detector_mutant", 1)
    with open(os.path.join(folder, "mutant.sv"), "w") as handle:
        handle.write(text)
    with open(os.path.join(folder, "miter.sv"), "w") as handle:
        handle.write(MITER)
    files = [os.path.join(ROOT, path) for path in SOURCES] + ["mutant.sv", "miter.sv"]
    with open(os.path.join(folder, "proof.sby"), "w") as handle:
        handle.write("[options]\nmode prove\ndepth 8\n\n[engines]\nsmtbmc\n\n[script]\n")
        handle.write(f"read_slang -D SYNTHESIS {' '.join(os.path.basename(path) for path in files)} "
                     "--top cpd_miter\nprep -top cpd_miter\nmemory_map\nopt -fast\n\n[files]\n")
        handle.write("\n".join(files) + "\n")
    run = subprocess.run(["sby", "-f", "proof.sby"], cwd=folder, capture_output=True, text=True,
                         timeout=1200)
    status = [line for line in run.stdout.splitlines() if "DONE" in line]
    print("\n".join(run.stdout.splitlines()[-3:]))
    if run.returncode == 0 and status and "PASS" in status[-1]:
        return None
    return f"row {row[0]}: not proved ({status[-1] if status else 'no status'})"


def main():
    ids = sys.argv[1:]
    found = rows(ids)
    missing = [number for number in ids if number not in found]
    if not ids or missing:
        print(f"FAIL: rows {missing or 'none'} not in the mutant table")
        sys.exit(1)
    problems = []
    for number in ids:
        outcome = prove(found[number])
        print(f"row {number}: {found[number][5]} -> {found[number][6]}: "
              f"{'proved equivalent' if outcome is None else outcome}")
        if outcome is not None:
            problems.append(outcome)
    print("PASS" if not problems else "FAIL: " + "; ".join(problems))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
