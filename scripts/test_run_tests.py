#!/usr/bin/env python3
import argparse
import contextlib
import io
import json
import os
import sys
import tempfile
import traceback

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import run_tests  # noqa: E402

CASE = "top/align_independent8"


def figure(name, value, limit, ok):
    return {"name": name, "value": str(value), "limit": limit, "pass": ok}


def figures(wrong="53", ratio="1.1420", status="PASS"):
    return [figure("status", status, "PASS", status == "PASS"),
            figure("mismatches", 0, "0", True),
            figure("job0.merge_rate", "2.060", ">= 1.8", True),
            figure("axi_byte_ratio", ratio, "<= 1.12", float(ratio) <= 1.12),
            figure("job0.vector_tiles", 2354, ">= 1400", True),
            figure("job0.wrong_vectors", wrong, "0", wrong == "0")]


def entries(*lines):
    return run_tests.parse_known([f"{CASE} {line}" for line in lines]).get(CASE, {})


def expect_error(line, words):
    try:
        run_tests.parse_known([line])
    except ValueError as error:
        assert words in str(error), error
        return
    raise AssertionError(f"accepted: {line}")


# parsing

def test_parse_entries():
    known = run_tests.parse_known(["# comment", "",
                                   f"{CASE} axi_byte_ratio 1.1420 long fetch windows",
                                   f"{CASE} job0.wrong_vectors 53 block edges"])
    assert sorted(known[CASE]) == ["axi_byte_ratio", "job0.wrong_vectors"]
    assert known[CASE]["axi_byte_ratio"].value == "1.1420"
    assert known[CASE]["job0.wrong_vectors"].reason == "block edges"


def test_parse_refusals():
    expect_error(f"{CASE} job0.wrong_vectors 53", "expected a test")
    expect_error(f"{CASE} block edges", "expected a test")
    expect_error("top/no_such_case job0.wrong_vectors 1 reason", "not a merge case")
    expect_error("unit/tile_fetch job0.wrong_vectors 1 reason", "not a merge case")
    expect_error(f"{CASE} mismatches 12 reason", "own verdict")
    expect_error(f"{CASE} status FAIL reason", "own verdict")
    try:
        entries("job0.wrong_vectors 53 one", "job0.wrong_vectors 52 two")
    except ValueError as error:
        assert "twice" in str(error)
    else:
        raise AssertionError("accepted a figure listed twice")


def test_listed_file_parses():
    known = run_tests.known_failures()
    for name, listed in known.items():
        assert listed, name


# verdicts

def test_unlisted_case():
    assert run_tests.verdict(0, None, {}) == ("PASS", [])
    assert run_tests.verdict(1, figures(), {})[0] == "FAIL"


def test_known_at_listed_values():
    listed = entries("axi_byte_ratio 1.142 fetch", "job0.wrong_vectors 53 edges")
    state, notes = run_tests.verdict(1, figures(), listed)
    assert state == "KNOWN", notes
    assert any("as listed" in note for note in notes)


def test_unlisted_figure_fails():
    state, notes = run_tests.verdict(1, figures(), entries("job0.wrong_vectors 53 edges"))
    assert state == "FAIL"
    assert any(note.startswith("axi_byte_ratio 1.1420 fails") for note in notes), notes


def test_other_value_fails():
    listed = entries("axi_byte_ratio 1.1420 fetch", "job0.wrong_vectors 53 edges")
    state, notes = run_tests.verdict(1, figures(wrong="54"), listed)
    assert state == "FAIL" and any("worse" in note for note in notes), notes
    state, notes = run_tests.verdict(1, figures(wrong="50"), listed)
    assert state == "FAIL" and any("better" in note for note in notes), notes
    state, notes = run_tests.verdict(1, figures(ratio="1.1300"), listed)
    assert state == "FAIL" and any("better" in note for note in notes), notes
    state, notes = run_tests.verdict(1, figures(wrong="0"), listed)
    assert state == "FAIL" and any("remove the entry" in note for note in notes), notes


def test_unordered_value_fails():
    vector = [figure("job0.slot1_tile_3_4_vector", "-4,4", "== -6,4", False)]
    state, notes = run_tests.verdict(1, vector, entries("job0.slot1_tile_3_4_vector -5,4 clip"))
    assert state == "FAIL" and any("other than the listed" in note for note in notes), notes


def test_unmeasured_figure_fails():
    listed = entries("axi_byte_ratio 1.1420 fetch", "job1.wrong_vectors 53 edges")
    state, notes = run_tests.verdict(1, figures(), listed)
    assert state == "FAIL" and any("not measured" in note for note in notes), notes


def test_simulation_verdict_not_excused():
    listed = entries("axi_byte_ratio 1.1420 fetch", "job0.wrong_vectors 53 edges")
    assert run_tests.verdict(1, None, listed)[0] == "FAIL"
    assert run_tests.verdict(-1, figures(), listed)[0] == "FAIL"
    assert run_tests.verdict(139, figures(), listed)[0] == "FAIL"
    assert run_tests.verdict(1, figures(status="FAIL"), listed)[0] == "FAIL"


# whole runs, with commands standing in for a case

def run_cases(commands, known):
    with tempfile.TemporaryDirectory() as folder:
        os.makedirs(os.path.join(folder, "logs"))
        tests = []
        for name, (command, stale, written) in commands.items():
            path = os.path.join(folder, name.replace("/", "_") + ".json")
            if stale:
                json.dump(stale, open(path, "w"))
            if written:
                json.dump(written, open(path + ".written", "w"))
                command = f"cp {path}.written {path} && {command}"
            tests.append(run_tests.Test(name, command, 60, figures=path))
        args = argparse.Namespace(build=folder, jobs=1)
        output = io.StringIO()
        with contextlib.redirect_stdout(output):
            results = run_tests.run_all(tests, args, known)
            code = run_tests.summarize(results)
        return code, {name: result[4] for name, result in results.items()}, output.getvalue()


def test_run_counts_known_apart():
    known = {CASE: entries("axi_byte_ratio 1.1420 fetch", "job0.wrong_vectors 53 edges")}
    commands = {CASE: ("exit 1", None, figures()), "top/plain": ("true", None, None)}
    code, states, output = run_cases(commands, known)
    assert states == {CASE: "KNOWN", "top/plain": "PASS"}, output
    assert code == 0 and "\n1 passed, 0 failed\n" in output, output
    assert "1 known, counted neither as passed nor as failed" in output, output


def test_stale_figures_ignored():
    known = {CASE: entries("axi_byte_ratio 1.1420 fetch", "job0.wrong_vectors 53 edges")}
    code, states, output = run_cases({CASE: ("exit 1", figures(), None)}, known)
    assert states == {CASE: "FAIL"} and code == 1, output
    assert "0 passed, 1 failed" in output, output


def main():
    tests = [(name, item) for name, item in globals().items() if name.startswith("test_")]
    passed = failed = 0
    for name, test in tests:
        try:
            test()
        except Exception:
            failed += 1
            print(f"FAIL {name}")
            traceback.print_exc()
        else:
            passed += 1
            print(f"ok   {name}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
