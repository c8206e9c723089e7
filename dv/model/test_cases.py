"""Directed top-level cases: every case builds, runs clean and reads back."""

import rzf_cases as cases
import rzf_model as rm


def test_every_case(tmp_path):
    assert cases.main(["rzf_cases.py", str(tmp_path)]) == 0
    names = (tmp_path / "cases.txt").read_text().split()
    assert names == list(cases.CASES)
    for name in names:
        desc_bytes, memory, index, build_cfg = rm.read_job_file(tmp_path / f"{name}.job")
        lines = (tmp_path / f"{name}.exp").read_text().splitlines()
        assert lines == rm.expected_lines(rm.run_job(desc_bytes, memory, build_cfg, index))
        assert lines[-1].startswith("C ")
        status = int(lines[-1].split()[2], 16) & 0xFF
        if name.startswith("desc_error"):
            assert status == rm.ST_DESC_ERROR and len(lines) == 1
        else:
            assert status == rm.ST_OK and len(lines) > 1


def test_unknown_case_is_refused(tmp_path):
    assert cases.main(["rzf_cases.py", str(tmp_path), "no_such_case"]) == 2
