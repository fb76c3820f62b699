"""Search the ML-DSA model for signing cases that the engine's tests need.

For each parameter set, keys come from KeyGen_internal with seeds xi = 0, 1,
... (32 bytes, little endian) and messages are m = 0, 1, ... (4 bytes,
little endian), signed in PURE mode with an empty ctx and rnd = 0 (the
deterministic variant), with SampleInBall bounded to two SHAKE256 blocks as
in the engine. From these signatures the search keeps:

- a message accepted at the first iteration;
- the message that needs the most iterations (the first found on ties);
- messages that need exactly 2, 3 and 4 iterations, for builds with a
  MIN_LOOP_LIMIT of 2 or 3;
- for each check (z, r0, ct0, hint count above omega), a message whose first
  iteration is rejected by that check alone.

A check that no searched KeyGen key rejects alone is searched again with a
key whose t0 is replaced (rows of coefficients of magnitude 2^12 with
pseudo-random signs, two rows for ct0 and all but one for the hint count,
the others zero), which makes ct0 larger and hints more frequent. The ct0 check
can never reject at ML-DSA-65 and -87, because the norm of c t0 is at most
tau 2^12, below gamma2; the output says so instead of giving a case. Run as

    python3 -m dv.model.dsa_search [--keys K] [--messages N] [--jobs J] [--output FILE]

from the repository root to regenerate dv/tests/cases/mldsa_cases.json.
"""

import argparse
import concurrent.futures
import functools
import hashlib
import json
import pathlib
import time

import numpy as np

from . import dsa_engine, mldsa

DEFAULT_KEYS = 2
DEFAULT_MESSAGES = 1000
CRAFTED_MESSAGES = 5000
BATCH = 100
CHECKS = ("z", "r0", "ct0", "hint")
EXACT_ITERATIONS = (2, 3, 4)
LOOP_LIMIT_BUILDS = (2, 3)
CRAFTED_LABEL = b"dsa_search t0 signs"
RESULT_PATH = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "mldsa_cases.json"
PSETS = {44: dsa_engine.Pset.ML_DSA_44, 65: dsa_engine.Pset.ML_DSA_65, 87: dsa_engine.Pset.ML_DSA_87}


def seed_from_index(index):
    return index.to_bytes(32, "little")


def message_from_index(index):
    return index.to_bytes(4, "little")


@functools.lru_cache(maxsize=8)
def secret_key(size, xi, t0_rows=0):
    """sk of KeyGen_internal(xi), or with t0 replaced in t0_rows rows (see crafted_t0)."""
    params = mldsa.PARAMETER_SETS[size]
    pair = mldsa.keygen_internal(params, xi)
    if not t0_rows:
        return pair.sk
    return mldsa.sk_encode(params, pair.rho, pair.key, pair.tr, pair.s1, pair.s2, crafted_t0(params, t0_rows))


def crafted_t0(params, rows):
    """t0 whose first `rows` rows hold 2^12 or -(2^12 - 1), the sign of coefficient j of row r
    being bit 256 r + j of SHAKE256(CRAFTED_LABEL), and whose other rows are zero. Independent
    signs keep a large ct0 coefficient from bringing a run of large neighbours, and so many hints."""
    stream = np.frombuffer(mldsa.shake256(CRAFTED_LABEL, rows * mldsa.N // 8), dtype=np.uint8)
    bits = np.unpackbits(stream, bitorder="little").reshape(rows, mldsa.N)
    t0 = np.zeros((params.k, mldsa.N), dtype=np.int64)
    t0[:rows] = np.where(bits == 1, mldsa.Q - ((1 << (mldsa.D - 1)) - 1), 1 << (mldsa.D - 1))
    return t0


def crafted_rows(params, check):
    """Rows of t0 replaced to reach a check: two for ct0, which keeps the hint count low, and all
    but one for the hint count, which puts the mean count near omega so that a signature is still
    accepted within a few iterations."""
    return 2 if check == "ct0" else params.k - 1


def case_secret_key(case):
    """The sk of a case of the output file."""
    return secret_key(case["size"], bytes.fromhex(case["xi"]), case["t0_rows"])


def sign_message(size, xi, t0_rows, index, max_iterations=None):
    """Sign message `index` and return the trace summary."""
    params = mldsa.PARAMETER_SETS[size]
    sk = secret_key(size, xi, t0_rows)
    m_prime = mldsa.pure_message(message_from_index(index))
    result = mldsa.sign_internal(params, sk, m_prime, bytes(mldsa.RND_BYTES), max_iterations=max_iterations,
                                 ball_bytes=dsa_engine.BALL_BYTES)
    first = result.trace[0]
    return {
        "index": index,
        "iterations": result.iterations,
        "accepted": result.accepted,
        "reasons": [step.reasons for step in result.trace],
        "first_iteration": {
            "z_norm": first.z_norm,
            "r0_norm": first.r0_norm,
            "ct0_norm": first.ct0_norm,
            "hint_count": first.hint_count,
        },
        "mu": result.mu.hex(),
        "sigma_sha256": hashlib.sha256(result.sigma).hexdigest() if result.accepted else None,
    }


def make_case(name, size, xi, t0_rows, summary, description):
    case = {
        "name": name,
        "description": description,
        "size": size,
        "parameter_set": mldsa.PARAMETER_SETS[size].name,
        "pset": int(PSETS[size]),
        "xi": xi.hex(),
        "key": "keygen_t0_replaced" if t0_rows else "keygen",
        "t0_rows": t0_rows,
        "sk_sha256": hashlib.sha256(secret_key(size, xi, t0_rows)).hexdigest(),
        "mode": "PURE",
        "message": message_from_index(summary["index"]).hex(),
        "ctx": "",
        "hedged": False,
        "rnd": bytes(mldsa.RND_BYTES).hex(),
    }
    case.update({key: summary[key] for key in ("iterations", "reasons", "first_iteration", "mu", "sigma_sha256")})
    return case


def alone(summary, check):
    return summary["reasons"][0] == [check]


def search_keygen(size, keys, messages, pool):
    """Full signatures of every (key, message); returns the chosen cases and the checks not found alone."""
    found = {}
    most = None
    for key_index in range(keys):
        xi = seed_from_index(key_index)
        futures = [pool.submit(sign_message, size, xi, 0, index) for index in range(messages)]
        for future in futures:
            summary = future.result()
            if most is None or summary["iterations"] > most[1]["iterations"]:
                most = (xi, summary)
            if summary["iterations"] == 1:
                found.setdefault("first_iteration_accept", (xi, summary))
            if summary["iterations"] in EXACT_ITERATIONS:
                found.setdefault(f"iterations_{summary['iterations']}", (xi, summary))
            for check in CHECKS:
                if alone(summary, check):
                    found.setdefault(f"{check}_alone", (xi, summary))
    found["most_iterations"] = most
    return found


def search_crafted(size, check, pool):
    """First message whose first iteration the crafted key's check alone rejects: (xi, t0 rows,
    summary), or None."""
    xi = seed_from_index(0)
    rows = crafted_rows(mldsa.PARAMETER_SETS[size], check)
    for start in range(0, CRAFTED_MESSAGES, BATCH):
        futures = [pool.submit(sign_message, size, xi, rows, index, 1) for index in range(start, start + BATCH)]
        for future in futures:
            summary = future.result()
            if alone(summary, check):
                return xi, rows, sign_message(size, xi, rows, summary["index"])
    return None


DESCRIPTIONS = {
    "first_iteration_accept": "accepted at the first iteration",
    "most_iterations": "the most iterations among the signatures searched",
    "iterations_2": "accepted at exactly the second iteration",
    "iterations_3": "accepted at exactly the third iteration",
    "iterations_4": "accepted at exactly the fourth iteration",
    "z_alone": "first iteration rejected by the z norm check alone",
    "r0_alone": "first iteration rejected by the r0 norm check alone",
    "ct0_alone": "first iteration rejected by the ct0 norm check alone",
    "hint_alone": "first iteration rejected by the hint count above omega alone",
}


def search_parameter_set(size, keys, messages, pool):
    params = mldsa.PARAMETER_SETS[size]
    started = time.monotonic()
    found = search_keygen(size, keys, messages, pool)
    cases = {name: make_case(name, size, xi, 0, summary, DESCRIPTIONS[name])
             for name, (xi, summary) in found.items()}
    crafted_searches = {}
    unreachable = {}
    for check in CHECKS:
        name = f"{check}_alone"
        if name in cases:
            continue
        if check == "ct0" and params.tau * (1 << (mldsa.D - 1)) < params.gamma2:
            unreachable[name] = (
                f"the norm of c t0 is at most tau 2^12 = {params.tau << (mldsa.D - 1)}, "
                f"below gamma2 = {params.gamma2}, for every sk that decodes"
            )
            continue
        hit = search_crafted(size, check, pool)
        crafted_searches[name] = CRAFTED_MESSAGES if hit is None else hit[2]["index"] + 1
        if hit is None:
            unreachable[name] = f"not found among {CRAFTED_MESSAGES} messages with the replaced t0"
            continue
        cases[name] = make_case(name, size, *hit, DESCRIPTIONS[name])
    order = list(DESCRIPTIONS)
    loop_limit_cases = []
    for limit in LOOP_LIMIT_BUILDS:
        for name in (f"iterations_{limit}", f"iterations_{limit + 1}", "most_iterations"):
            if name in cases:
                iterations = cases[name]["iterations"]
                loop_limit_cases.append({
                    "min_loop_limit": limit,
                    "loop_limit": limit,
                    "case": name,
                    "status": "OK" if iterations <= limit else "LOOP_LIMIT",
                    "iterations_register": min(iterations, limit),
                })
    return {
        "search": {
            "keys": keys,
            "messages_per_key": messages,
            "signatures_searched": keys * messages,
            "crafted_key_messages_searched": crafted_searches,
            "seconds": round(time.monotonic() - started, 1),
        },
        "cases": [cases[name] for name in order if name in cases],
        "unreachable": unreachable,
        "loop_limit_cases": loop_limit_cases,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--keys", type=int, default=DEFAULT_KEYS)
    parser.add_argument("--messages", type=int, default=DEFAULT_MESSAGES)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sizes", type=int, nargs="+", default=sorted(mldsa.PARAMETER_SETS))
    parser.add_argument("--output", type=pathlib.Path, default=RESULT_PATH)
    arguments = parser.parse_args()
    result = {
        "generated_by": "dv/model/dsa_search.py (python3 -m dv.model.dsa_search); do not edit",
        "description": (
            "ML-DSA signing cases found by a search in the model. Keys are KeyGen_internal(xi) with xi the "
            "32-byte little-endian key index, or, where key is keygen_t0_replaced, that sk with t0 rows "
            f"0 to t0_rows - 1 set to 2^12 where bit 256 r + j of SHAKE256({CRAFTED_LABEL.decode()!r}) is 0 "
            "and to -(2^12 - 1) where it is 1 (coefficient j of row r), and the other rows set to zero. "
            "Each case signs the 4-byte "
            "little-endian message index in PURE mode with an empty ctx and rnd of zeros, with SampleInBall "
            "bounded to two SHAKE256 blocks. reasons lists, for each iteration, the checks that rejected it "
            "(an empty list for the accepted one). A case named CHECK_alone has a first iteration that only "
            "CHECK rejects."
        ),
        "search_bounds": {
            "key_indices": f"0 to keys - 1 per parameter set (keys = {arguments.keys})",
            "message_indices": f"0 to messages_per_key - 1 per key (messages_per_key = {arguments.messages})",
            "crafted_key_messages": f"at most {CRAFTED_MESSAGES}, first iteration only",
        },
        "parameter_sets": {},
    }
    with concurrent.futures.ProcessPoolExecutor(max_workers=arguments.jobs) as pool:
        for size in arguments.sizes:
            found = search_parameter_set(size, arguments.keys, arguments.messages, pool)
            result["parameter_sets"][str(size)] = found
            names = [case["name"] for case in found["cases"]]
            print(f"ML-DSA-{size}: {found['search']['seconds']} s, {names}, unreachable {list(found['unreachable'])}")
    arguments.output.parent.mkdir(parents=True, exist_ok=True)
    arguments.output.write_text(json.dumps(result, indent=1) + "\n")
    print(f"wrote {arguments.output}")


if __name__ == "__main__":
    main()
