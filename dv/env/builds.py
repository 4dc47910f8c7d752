import os

from model.wwk_model import BUILD

TMR_OFF = "WWK_TMR_OFF"
TIMECODE_OFF = "WWK_TIMECODE_OFF"


def run_defines():
    """Defines the design was compiled with, as the make rules pass them in DV_DEFINES."""
    text = os.environ.get("DV_DEFINES")
    if text is None:
        raise AssertionError("DV_DEFINES is not set, so the build under test is unknown; "
                             "run the tests through the make targets")
    return set(text.split())


def build_options():
    """Model options of the build under test, for Env(..., **build_options())."""
    defines = run_defines()
    return {"tmr": TMR_OFF not in defines, "timecode": TIMECODE_OFF not in defines}


async def check_build(env):
    """Read BUILD against the defines of the run and return (tmr, timecode).

    The model takes its options from the defines, so a BUILD register that disagrees
    with the compiled build fails here rather than in a later comparison.
    """
    options = build_options()
    env.model.tmr = options["tmr"]
    env.model.timecode = options["timecode"]
    await env.read(BUILD)
    env.log.info("BUILD reads %#x: TMR %s, time-codes %s", env.model.reg_read(BUILD)[0],
                 "built" if options["tmr"] else "removed", "built" if options["timecode"] else "removed")
    return options["tmr"], options["timecode"]
