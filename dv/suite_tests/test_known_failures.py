"""The suite runner and make formal against failures that dv/known_failures.txt waives and does not."""

import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
# SUITE_RUNNER points the tests at another copy of the runner, which reads the list beside it
RUNNER = os.environ.get("SUITE_RUNNER", os.path.join(ROOT, "dv", "run_suite.py"))

# What run_tests.sh prints for wrerr_pair as it fails on the design
WRERR_PAIR = """\
PASS reduced/w1c_ring_error
FAIL reduced/wrerr_pair
    ERROR host.txt line 68: 0 of 1 transactions held at 1500010c00 after 20000 cycles
    ERROR host.txt line 70: released responses at 1500010c00 and 1510010c00 not delivered
    ERROR host.txt line 114: 0 of 1 transactions held at 1510026400 after 20000 cycles
    ERROR host.txt line 115: released responses at 1500026400 and 1510026400 not delivered
    ERROR host.txt line 159: 0 of 1 transactions held at 151003bc00 after 20000 cycles
    ERROR host.txt line 160: released responses at 150003bc00 and 151003bc00 not delivered
    FAIL /work/dv/tests/cases/wrerr_pair: {errors} errors (95621 cycles)
    log: /work/build/top_reduced/reduced/run_wrerr_pair.log
PASS reduced/window_carry
2 passed, 1 failed
"""

# The same run with a byte of an LLR beat written twice
WRERR_PAIR_REWRITE = WRERR_PAIR.replace("    FAIL /work", """\
    ERROR axi_mem: bytes of beat 1500010d40 written twice (mask 00000000000000ff)
    FAIL /work""")

# What run_perf.sh prints for capacity_noise as it misses its cycle target
CAPACITY_NOISE = """\
run PASS full/capacity
{run}figure capacity.bitexact 1 target 1 PASS
figure capacity.cycles 27904 target <=28873 PASS
PASS perf/capacity
figure capacity_noise.bitexact {bitexact} target 1 {bitexact_verdict}
figure capacity_noise.cycles 29941 target <=28873 MISS
figure capacity_noise.read_cycles_per_tile 233.9 target <=432 PASS
    read channel: 203.1 H beats per tile
figure capacity_noise.las_cycles_per_tile 526.0 target <=549 PASS
FAIL perf/capacity_noise ({why})
1 passed, 1 failed
"""
CAPACITY_NOISE_KNOWN = CAPACITY_NOISE.format(run="run PASS full/capacity_noise\n", bitexact=1, bitexact_verdict="PASS",
                                             why="1 figures missed")
CAPACITY_NOISE_BITEXACT = CAPACITY_NOISE.format(
    run="""\
run FAIL full/capacity_noise
    ERROR memory 2410000c40: expected 3f seen 00
    ERROR expect.hex: 1 bytes differ in 1 of 4608 beats
    FAIL /work/build/perf_short/cases_short/capacity_noise: 1 errors (29941 cycles)
    log: /work/build/perf_short/tb/full/run_capacity_noise.log
""",
    bitexact=0, bitexact_verdict="MISS",
    why="testbench errors, see /work/build/perf_short/tb/full/run_capacity_noise.log, 2 figures missed")


def run_suite(tmp_path, outputs, timeout=60, ending="exit 1"):
    """Run the runner on entries that print the given text."""
    lines = []
    for name, text in outputs.items():
        path = tmp_path / (name + ".txt")
        path.write_text(text)
        lines.append("%s | %d | cat %s; %s" % (name, timeout, path, ending))
    suite = tmp_path / "suite.txt"
    suite.write_text("\n".join(lines) + "\n")
    return subprocess.run([sys.executable, RUNNER, "--suite", str(suite), "--build", str(tmp_path / "build"),
                           "--jobs", "2"], capture_output=True, text=True, timeout=120,
                          env=dict(os.environ, TIMEOUT_SCALE="1"))


def test_known_failures_are_waived(tmp_path):
    result = run_suite(tmp_path, {"top_reduced": WRERR_PAIR.format(errors=6), "perf_short": CAPACITY_NOISE_KNOWN})
    assert result.returncode == 0, result.stdout
    assert "known issues: top_reduced/wrerr_pair" in result.stdout
    assert "known issues: perf_short/capacity_noise" in result.stdout
    assert result.stdout.splitlines()[-1] == "3 passed, 2 failed"


def test_byte_written_twice_fails(tmp_path):
    result = run_suite(tmp_path, {"top_reduced": WRERR_PAIR_REWRITE.format(errors=7)})
    assert result.returncode == 1, result.stdout
    assert "unexpected failures: top_reduced" in result.stdout
    assert "not waived by its known-failures entry: ERROR axi_mem: bytes of beat 1500010d40 written twice" \
        in result.stdout


def test_error_count_beyond_printed_lines_fails(tmp_path):
    result = run_suite(tmp_path, {"top_reduced": WRERR_PAIR.format(errors=21)})
    assert result.returncode == 1, result.stdout
    assert "unexpected failures: top_reduced" in result.stdout


def test_bitexact_miss_fails(tmp_path):
    result = run_suite(tmp_path, {"perf_short": CAPACITY_NOISE_BITEXACT})
    assert result.returncode == 1, result.stdout
    assert "unexpected failures: perf_short" in result.stdout
    assert "not waived by its known-failures entry: figure capacity_noise.bitexact 0 target 1 MISS" in result.stdout


def test_unlisted_case_fails(tmp_path):
    text = WRERR_PAIR.format(errors=6).replace("wrerr_pair", "wrerr_single")
    result = run_suite(tmp_path, {"top_reduced": text})
    assert result.returncode == 1, result.stdout


def test_failures_that_name_no_case_fail(tmp_path):
    text = WRERR_PAIR.format(errors=6).replace("2 passed, 1 failed", "2 passed, 2 failed")
    result = run_suite(tmp_path, {"top_reduced": text})
    assert result.returncode == 1, result.stdout


def test_output_without_closing_line_fails(tmp_path):
    text = WRERR_PAIR.format(errors=6).replace("2 passed, 1 failed\n", "")
    result = run_suite(tmp_path, {"top_reduced": text})
    assert result.returncode == 1, result.stdout


def test_time_out_fails(tmp_path):
    result = run_suite(tmp_path, {"top_reduced": WRERR_PAIR.format(errors=6)}, timeout=1, ending="sleep 20")
    assert result.returncode == 1, result.stdout
    assert "unexpected failures: top_reduced" in result.stdout


def formal_tree(tmp_path, status, listing):
    """A copy of run_formal.sh and the runner with one proof, dl_demo, whose sby ends with status."""
    formal = tmp_path / "dv" / "formal"
    (formal / "dl_demo").mkdir(parents=True)
    (formal / "dl_demo" / "dl_demo.sby").write_text("")
    shutil.copy(os.path.join(ROOT, "dv", "formal", "run_formal.sh"), formal)
    shutil.copy(RUNNER, tmp_path / "dv" / "run_suite.py")
    (tmp_path / "dv" / "known_failures.txt").write_text(listing)
    tools = tmp_path / "bin"
    tools.mkdir()
    for tool in ("yosys", "yosys-smtbmc", "bitwuzla"):
        (tools / tool).write_text("#!/bin/sh\n")
    (tools / "sby").write_text("""#!/bin/sh
echo 'SBY  1:02:03 [dl_demo] summary: failed assertion dl_demo_formal.slot_held at dl_demo_formal.sv:41.5-41.48'
echo 'SBY  1:02:03 [dl_demo] DONE (%s, rc=2)'
exit 2
""" % status)
    for path in tools.iterdir():
        path.chmod(0o755)
    env = dict(os.environ, PATH="%s:%s" % (tools, os.environ["PATH"]), PYTHON=sys.executable,
               BUILD_DIR=str(tmp_path / "build"), JOBS="1")
    return subprocess.run(["bash", str(formal / "run_formal.sh")], capture_output=True, text=True, timeout=60,
                          env=env)


DEMO_LISTING = r"""formal/dl_demo | the slot is released one cycle early
    waive FAIL dl_demo \(FAIL, \d+ s, log \S+\)
    waive SBY .* \[dl_demo\] summary: failed assertion dl_demo_formal\.slot_held at .*
"""


def test_formal_listed_failure_is_waived(tmp_path):
    result = formal_tree(tmp_path, "FAIL", DEMO_LISTING)
    assert result.returncode == 0, result.stdout
    assert "known issue: the slot is released one cycle early" in result.stdout


def test_formal_listed_proof_with_other_status_fails(tmp_path):
    result = formal_tree(tmp_path, "ERROR", DEMO_LISTING)
    assert result.returncode == 1, result.stdout
    assert "not waived by its known-failures entry: FAIL dl_demo (ERROR," in result.stdout


def test_formal_unlisted_failure_fails(tmp_path):
    result = formal_tree(tmp_path, "FAIL", DEMO_LISTING.replace("dl_demo |", "dl_other |"))
    assert result.returncode == 1, result.stdout


def test_listing_without_waiver_is_refused(tmp_path):
    result = formal_tree(tmp_path, "FAIL", "formal/dl_demo | the slot is released one cycle early\n")
    assert result.returncode == 1, result.stdout
    assert "dl_demo has no waive line" in result.stdout
