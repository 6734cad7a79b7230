"""Figure workload: 16 back-to-back BCONV jobs, N = 1,024, S = 4, T = 8, three tables in rotation."""

SEED = 533
MACS = 16
JOBS = 16


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=5)
    tables = []
    for _ in range(3):
        moduli = scenario.moduli(12)
        tables.append((moduli, scenario.place_table(scenario.bconv_table(moduli[:4], moduli[4:]))))
    jobs = []
    for k in range(JOBS):
        moduli, address = tables[k % 3]
        jobs.append(scenario.bconv(1024, moduli[:4], moduli[4:], table_addr=address))
    scenario.submit(0, jobs)
    scenario.wait(0)
