"""Design-review case R1: BCONV jobs with three distinct tables in rotation, every output checked."""

SEED = 515
N = 1024
JOBS = 7


def build(scenario):
    scenario.setup_ring(0, size=3)
    tables = []
    for _ in range(3):
        moduli = scenario.moduli(12)
        address = scenario.place_table(scenario.bconv_table(moduli[:4], moduli[4:]))
        tables.append((moduli, address))
    jobs = []
    for k in range(JOBS):
        moduli, address = tables[k % 3]
        jobs.append(scenario.bconv(N, moduli[:4], moduli[4:], table_addr=address))
    scenario.submit(0, jobs)
    scenario.wait(0)
