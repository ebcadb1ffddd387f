"""List one-line mutant candidates of RTL files as TSV rows.

Each row is class, file, line, old text, new text and the test that should
catch the fault. The fault is the first operator of OPERATORS that applies to
the line.
"""

import re
import sys

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    (">=", ">"),
    ("<=", "<"),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (">>>", ">>"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("~", ""),
]

# Unit benches that exist for a unit; others are caught at the top level
UNIT_TESTS = {
    "lor_ec": "dv/unit/ec",
    "lor_canc": "dv/unit/ec",
    "lor_next": "dv/unit/ec",
    "lor_lms": "dv/unit/lms",
    "lor_slicer": "dv/unit/slicer",
    "lor_slc": "dv/unit/slicer",
    "lor_booth_mul": "dv/unit/booth",
    "lor_csr": "dv/unit/csr/test_csr.py",
    "lor_seq": "dv/unit/csr/test_seq.py",
    "lor_ted": "dv/unit/csr/test_ted.py",
    "lor_mon": "dv/unit/csr/test_mon.py",
    "lor_afe": "dv/unit/front",
    "lor_rxf": "dv/unit/front",
    "lor_rxfront": "dv/unit/front",
    "lor_ffe": "dv/unit/ffe",
    "lor_booth_lanes": "dv/unit/ffe",
}
TOP_TEST = "dv/tests"

NONBLOCKING = re.compile(r"^\s*[\w.\[\]:'{}, +-]+?\s*<=")

CONTROL = re.compile(r"\b(if|case|state|count|counter|enable|valid|wen|ready|"
                     r"qualify|phase|slot|edge|mode|hold|run|select|freeze)\b|_en\b|_q\s*<=.*\?")


def test_for(path):
    name = path.rsplit("/", 1)[-1].removesuffix(".sv")
    for prefix, test in UNIT_TESTS.items():
        if name == prefix or name.startswith(prefix + "_"):
            return test
    return TOP_TEST


def candidates(path):
    in_block_comment = False
    for number, text in enumerate(open(path).read().splitlines(), start=1):
        code = text.split("//", 1)[0]
        if in_block_comment or "/*" in code:
            in_block_comment = "*/" not in code
            continue
        stripped = code.strip()
        if not stripped or stripped.startswith(("localparam", "parameter", "import", "`")):
            continue
        if re.match(r"^(input|output|logic|module|endmodule|function|typedef)\b", stripped):
            continue
        # In a nonblocking assignment only the right-hand side is mutated, so
        # the operator list never turns the assignment itself into a compare
        assign = NONBLOCKING.match(code)
        head, body = (code[:assign.end()], code[assign.end():]) if assign else ("", code)
        for old, new in OPERATORS:
            if old in body:
                mutated = head + body.replace(old, new, 1)
                cls = "control" if CONTROL.search(code) else "datapath"
                yield cls, number, stripped, mutated.strip()
                break


def main(paths):
    for path in paths:
        for cls, number, old, new in candidates(path):
            print("\t".join([cls, path, str(number), old, new, test_for(path)]))


if __name__ == "__main__":
    main(sys.argv[1:])
