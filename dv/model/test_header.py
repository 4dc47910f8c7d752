import pathlib
import subprocess

from model import wwk_model as model

HEADER = pathlib.Path(__file__).resolve().parents[2] / "sw" / "wwk_router_regs.h"

# header name, expected value from the model's register map and command format
EXPECTED = {
    **{f"WWK_{spec[0]}_OFFSET": offset for offset, spec in model.REGISTERS.items()},
    "WWK_DISAGREE_OFFSET(2)": model.DISAGREE[2],
    "WWK_TABLE_OFFSET(0)": model.TABLE_BASE,
    "WWK_TABLE_OFFSET(223)": model.TABLE_BASE + 4 * 223,
    "WWK_ID_VALUE": model.ID_VALUE,
    "WWK_PORT_ENABLE_RESET": model.REGISTERS[model.PORT_ENABLE][2],
    "WWK_PORT_ENABLE_MASK": model.REGISTERS[model.PORT_ENABLE][3],
    "WWK_TIMEOUT_PRESCALE_RESET": model.REGISTERS[model.TIMEOUT_PRESCALE][2],
    "WWK_TIMEOUT_PRESCALE_MASK": model.REGISTERS[model.TIMEOUT_PRESCALE][3],
    "WWK_TIMEOUT_LIMIT_RESET": model.REGISTERS[model.TIMEOUT_LIMIT][2],
    "WWK_TIMEOUT_LIMIT_MASK": model.REGISTERS[model.TIMEOUT_LIMIT][3],
    "WWK_SCRUB_PERIOD_RESET": model.REGISTERS[model.SCRUB_PERIOD][2],
    "WWK_SCRUB_PERIOD_MASK": model.REGISTERS[model.SCRUB_PERIOD][3],
    "WWK_TIMECODE_MASK": model.REGISTERS[model.TIMECODE][3],
    "WWK_IRQ_MASK": model.REGISTERS[model.IRQ_STATUS][3],
    "WWK_COUNT_MASK": model.COUNT_MAX,
    "WWK_ECC_LAST_INDEX_MASK": model.REGISTERS[model.ECC_LAST_INDEX][3],
    "WWK_PORT_FLAGS_MASK": model.REGISTERS[model.TIMEOUT_FLAGS][3],
    "WWK_IRQ_DISAGREE": 1 << model.IRQ_DISAGREE,
    "WWK_IRQ_CORRECTED": 1 << model.IRQ_CORRECTED,
    "WWK_IRQ_UNCORRECTABLE": 1 << model.IRQ_UNCORRECTABLE,
    "WWK_IRQ_TIMEOUT": 1 << model.IRQ_TIMEOUT,
    "WWK_IRQ_INVALID_ADDR": 1 << model.IRQ_INVALID_ADDR,
    "WWK_IRQ_CMD_DROPPED": 1 << model.IRQ_CMD_DROPPED,
    "WWK_IRQ_PARITY": 1 << model.IRQ_PARITY,
    "WWK_TABLE_WORDS": model.TABLE_WORDS,
    "WWK_TABLE_INDEX(254)": 254 - 32,
    "WWK_TABLE_MASK_MASK": 0x1FFFF,
    "WWK_TABLE_DELETE": 1 << 17,
    "WWK_TABLE_HIGH_PRIO": 1 << 18,
    "WWK_CMD_MAX_PATH": model.MAX_REPLY_PATH,
    "WWK_CMD_OP_READ": model.OP_READ,
    "WWK_CMD_OP_WRITE": model.OP_WRITE,
    "WWK_CMD_BYTES(3)": 3 + 9,
    "WWK_STATUS_OK": model.STATUS_OK,
    "WWK_STATUS_CRC": model.STATUS_CRC,
    "WWK_STATUS_LENGTH": model.STATUS_LENGTH,
    "WWK_STATUS_OPCODE": model.STATUS_OPCODE,
    "WWK_STATUS_ADDRESS": model.STATUS_ADDRESS,
    "WWK_STATUS_TABLE": model.STATUS_UNCORRECTABLE,
}


def test_header_matches_register_map(tmp_path):
    lines = [f'#include "{HEADER}"', "#include <stdio.h>", "int main(void) {"]
    lines += [f'  printf("%s %lu\\n", "{name}", (unsigned long)({name}));' for name in EXPECTED]
    lines += ["  return 0;", "}"]
    source = tmp_path / "regs.c"
    source.write_text("\n".join(lines))
    program = tmp_path / "regs"
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-o", program, source], check=True)
    output = subprocess.run([program], check=True, capture_output=True, text=True).stdout

    seen = dict(line.rsplit(" ", 1) for line in output.splitlines())
    wrong = {name: (int(seen[name]), value) for name, value in EXPECTED.items() if int(seen[name]) != value}
    assert not wrong, f"header value, model value: {wrong}"
