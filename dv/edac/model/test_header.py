import pathlib
import subprocess

import edac_model as model

HEADER = pathlib.Path(__file__).resolve().parents[3] / "sw" / "wwk_edac_regs.h"

# header name, expected value from the model's register map
EXPECTED = {
    **{f"WWK_EDAC_{spec[0]}_OFFSET": offset for offset, spec in model.REGISTERS.items()},
    "WWK_EDAC_DISAGREE_OFFSET(2)": model.DISAGREE_2,
    "WWK_EDAC_ID_VALUE": model.ID_VALUE,
    "WWK_EDAC_CTRL_SCRUB_EN": model.CTRL_SCRUB_EN,
    "WWK_EDAC_CTRL_WB_EN": model.CTRL_WB_EN,
    "WWK_EDAC_CTRL_INIT_START": model.CTRL_INIT_START,
    "WWK_EDAC_CTRL_MASK": model.REGISTERS[model.CTRL][3],
    "WWK_EDAC_CTRL_RESET": model.REGISTERS[model.CTRL][2],
    "WWK_EDAC_STATUS_INIT_BUSY": model.STATUS_INIT_BUSY,
    "WWK_EDAC_STATUS_LOG_VALID": model.STATUS_LOG_VALID,
    "WWK_EDAC_STATUS_WB_SHIFT": model.STATUS_WB_SHIFT,
    "WWK_EDAC_STATUS_WB_BANK(3)": 1 << model.STATUS_WB_SHIFT + 3,
    "WWK_EDAC_BUILD_TMR": model.BUILD_TMR,
    "WWK_EDAC_SCRUB_PERIOD_MASK": model.REGISTERS[model.SCRUB_PERIOD][3],
    "WWK_EDAC_SCRUB_PERIOD_RESET": model.REGISTERS[model.SCRUB_PERIOD][2],
    "WWK_EDAC_SCRUB_POSITION_MASK": model.REGISTERS[model.SCRUB_POSITION][3],
    "WWK_EDAC_SCRUB_POSITION_RESET": model.REGISTERS[model.SCRUB_POSITION][2],
    "WWK_EDAC_LOG_ADDR_MASK": model.LOG_ADDR_MASK,
    "WWK_EDAC_LOG_DOUBLE": model.LOG_DOUBLE,
    "WWK_EDAC_LOG_SCRUB": model.LOG_SCRUB,
    "WWK_EDAC_LOG_PARTIAL": model.LOG_PARTIAL,
    "WWK_EDAC_LOG_VALID": model.LOG_VALID,
    "WWK_EDAC_ERROR_LOG_RESET": model.REGISTERS[model.ERROR_LOG][2],
    "WWK_EDAC_INJECT_DATA_MASK": model.REGISTERS[model.INJECT_DATA][3],
    "WWK_EDAC_INJECT_CHECK_MASK": model.REGISTERS[model.INJECT_CHECK][3],
    "WWK_EDAC_INJECT_ARM": model.REGISTERS[model.INJECT_ARM][3],
    "WWK_EDAC_IRQ_DISAGREE": 1 << model.IRQ_DISAGREE,
    "WWK_EDAC_IRQ_PARITY": 1 << model.IRQ_PARITY,
    "WWK_EDAC_IRQ_CORRECTED": 1 << model.IRQ_CORRECTED,
    "WWK_EDAC_IRQ_UNCORRECTABLE": 1 << model.IRQ_UNCORRECTABLE,
    "WWK_EDAC_IRQ_INIT_DONE": 1 << model.IRQ_INIT_DONE,
    "WWK_EDAC_IRQ_MASK": model.IRQ_MASK,
    "WWK_EDAC_IRQ_STATUS_RESET": model.REGISTERS[model.IRQ_STATUS][2],
    "WWK_EDAC_IRQ_ENABLE_RESET": model.REGISTERS[model.IRQ_ENABLE][2],
    "WWK_EDAC_COUNT_MASK": model.COUNT_MAX,
}

# BUILD fields, from the model's value for a build of 4 banks of 512 words without TMR
BUILD_CONFIG = model.EdacConfig(banks=4, bank_words=512, scrub_starve=64, tmr=False)
BUILD_FIELDS = {
    "WWK_EDAC_BUILD_BANKS": 4,
    "WWK_EDAC_BUILD_LOG2_WORDS": 9,
    "WWK_EDAC_BUILD_STARVE": 64,
}


def compile_and_print(tmp_path, expressions):
    lines = [f'#include "{HEADER}"', "#include <stdio.h>", "int main(void) {"]
    lines += [f'  printf("%s %lu\\n", "{name}", (unsigned long)({expression}));'
              for name, expression in expressions.items()]
    lines += ["  return 0;", "}"]
    source = tmp_path / "regs.c"
    source.write_text("\n".join(lines))
    program = tmp_path / "regs"
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-o", program, source], check=True)
    output = subprocess.run([program], check=True, capture_output=True, text=True).stdout
    return {name: int(value) for name, value in (line.rsplit(" ", 1) for line in output.splitlines())}


def test_header_matches_register_map(tmp_path):
    seen = compile_and_print(tmp_path, {name: name for name in EXPECTED})
    wrong = {name: (seen[name], value) for name, value in EXPECTED.items() if seen[name] != value}
    assert not wrong, f"header value, model value: {wrong}"


def test_header_build_fields(tmp_path):
    build = BUILD_CONFIG.build_value
    expressions = {name: f"(({build}u & {name}_MASK) >> {name}_SHIFT)" for name in BUILD_FIELDS}
    expressions["TMR"] = f"({build}u & WWK_EDAC_BUILD_TMR)"
    seen = compile_and_print(tmp_path, expressions)
    assert seen.pop("TMR") == 0
    assert seen == BUILD_FIELDS
