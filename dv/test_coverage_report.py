"""Pass and fail cases of scripts/coverage_report.py on small made-up data."""

import subprocess
import sys
from pathlib import Path

import pytest

SCRIPT = Path(__file__).resolve().parent.parent / "scripts" / "coverage_report.py"

SOURCE = """module jtg_demo (input logic clk_i, input logic a_i, output logic q_o);
  always_ff @(posedge clk_i) begin
    if (a_i) q_o <= 1'b1;
    else q_o <= 1'b0;
  end
endmodule
"""

PLAN = """Demo test plan
==============

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Case
     - Cover points
     - Tests
   * - Both values of a
     - ``cov_a_high``,
       ``cov_a_low``
     - ``test_demo``

Other
-----

   * - ``cov_not_planned``
"""


def point(fields, count):
    key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
    return f"C '{key}' {count}\n"


def write_data(folder, root, hits):
    source = root / "rtl" / "jtg_demo.sv"
    text = "# SystemC::Coverage-3\n"
    for line in (3, 4):
        text += point(dict(f=source, l=line, n=4, t="line", o="if", S=line), 1)
    for name, count in hits.items():
        text += point(dict(f=root / "dv" / "tb" / "binds.sv", l=1, n=2, t="user", o=name), count)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "coverage.dat").write_text(text)


def run(tmp_path, hits, exclusions="", plan=PLAN):
    root = tmp_path / "src"
    (root / "rtl").mkdir(parents=True)
    (root / "rtl" / "jtg_demo.sv").write_text(SOURCE)
    (tmp_path / "testplan.rst").write_text(plan)
    (tmp_path / "exclusions.txt").write_text(exclusions)
    write_data(tmp_path / "data" / "case", root, hits)
    result = subprocess.run(
        [sys.executable, str(SCRIPT), str(tmp_path / "data"), "--source-root", str(root),
         "--plan", str(tmp_path / "testplan.rst"), "--exclusions", str(tmp_path / "exclusions.txt")],
        capture_output=True, text=True, check=False)
    return result.returncode, result.stdout + result.stderr


def test_every_point_hit_passes(tmp_path):
    rc, out = run(tmp_path, dict(cov_a_high=3, cov_a_low=1))
    assert rc == 0, out


def test_point_never_hit_fails(tmp_path):
    rc, out = run(tmp_path, dict(cov_a_high=3, cov_a_low=0))
    assert rc == 1
    assert "cov_a_low (Both values of a) was never hit" in out


def test_point_missing_from_data_fails(tmp_path):
    rc, out = run(tmp_path, dict(cov_a_high=3))
    assert rc == 1
    assert "cov_a_low (Both values of a) is not in the coverage data" in out


@pytest.mark.parametrize("rule, message", [
    ("rtl/jtg_demo.sv /no_such_text/ never there", "matches no line of rtl/jtg_demo.sv"),
    ("rtl/other.sv 3 file not in the data", "matches no line of rtl/other.sv"),
    ("rtl/jtg_demo.sv /endmodule/ a line without points", "none with a coverage point"),
])
def test_exclusion_without_a_point_fails(tmp_path, rule, message):
    rc, out = run(tmp_path, dict(cov_a_high=3, cov_a_low=1), exclusions=rule + "\n")
    assert rc == 1
    assert message in out


def test_exclusion_of_a_line_passes(tmp_path):
    rc, out = run(tmp_path, dict(cov_a_high=3, cov_a_low=1),
                  exclusions="rtl/jtg_demo.sv 4 the else arm\n")
    assert rc == 0, out
    assert "exclusions: 1 rules, 1 lines" in out


def test_plan_without_its_section_cannot_measure(tmp_path):
    rc, out = run(tmp_path, dict(cov_a_high=3, cov_a_low=1), plan="Demo test plan\n==============\n")
    assert rc == 1
    assert "no section 'Cover points'" in out
