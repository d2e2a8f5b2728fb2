from model import records as rec

# small enough that a boot watchdog test runs in reasonable time
BOOT_WATCHDOG_CYCLES = 200_000

DEFAULT = {"BOOT_WATCHDOG_CYCLES": BOOT_WATCHDOG_CYCLES}
REDUCED = {**DEFAULT, "ONLINE_EN": 0, "REPAIR_EN": 0, "OSC_EN": 0}
BUILDS = {
    "default": (DEFAULT, rec.DEFAULT_BUILD),
    "reduced": (REDUCED, rec.REDUCED_BUILD),
}


def run(module, build="default", seed=1, testcase=None):
    import runner

    parameters, _ = BUILDS[build]
    runner.run([module], parameters=parameters, name=f"top/{build}", seed=seed, testcase=testcase)
