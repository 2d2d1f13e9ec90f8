# The C register header compiles cleanly and every macro carries a value

import re
import shutil
import subprocess
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
HEADER = REPO_ROOT / "include" / "cw_demod_regs.h"
DEFINE = re.compile(r"^#define\s+(\w+)(\([^)]*\))?\s*(.*)$")


def test_header_compiles(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler on PATH"
    source = tmp_path / "use_header.c"
    source.write_text(f'#include "{HEADER}"\nunsigned base(void) {{ return CW_CHAN_BASE(1); }}\n')
    subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-c", str(source),
                    "-o", str(tmp_path / "use_header.o")], check=True)


def test_every_define_has_a_value():
    empty = []
    for line in HEADER.read_text().splitlines():
        match = DEFINE.match(line)
        if match and match.group(1) != "CW_DEMOD_REGS_H" and not match.group(3).strip():
            empty.append(match.group(1))
    assert not empty, f"macros without a value: {empty}"
