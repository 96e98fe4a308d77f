#!/usr/bin/env python3
"""Estimate how often an empty book meets BOOK_FULL while it fills with random keys."""

import argparse

import numpy as np


def fill(rng, trials, buckets, ways, orders):
    """Insert orders keys into each of trials empty books by the index's rule, and return the
    BOOK_FULL rejects and the fullest bucket of each book."""
    left = np.zeros((trials, buckets), np.int8)
    right = np.zeros((trials, buckets), np.int8)
    rows = np.arange(trials)
    rejects = np.zeros(trials, np.int64)
    for _ in range(orders):
        left_bucket = rng.integers(0, buckets, trials)
        right_bucket = rng.integers(0, buckets, trials)
        left_keys = left[rows, left_bucket]
        right_keys = right[rows, right_bucket]

        # the fuller half is never chosen, and the left half wins a tie
        to_left = left_keys <= right_keys
        full = to_left & (left_keys >= ways)
        rejects += full
        placed = to_left & ~full
        left[rows[placed], left_bucket[placed]] += 1
        right[rows[~to_left], right_bucket[~to_left]] += 1
    return rejects, np.maximum(left.max(axis=1), right.max(axis=1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--fills", type=int, default=100000)
    parser.add_argument("--batch", type=int, default=5000)
    parser.add_argument("--buckets", type=int, default=8192, help="buckets of each half")
    parser.add_argument("--ways", type=int, default=8)
    parser.add_argument("--orders", type=int, default=65536)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.fills <= 0 or args.batch <= 0:
        parser.error("--fills and --batch must be positive")

    rng = np.random.default_rng(args.seed)
    rejects = fills_rejected = done = 0
    fullest = np.zeros(args.ways + 1, np.int64)
    while done < args.fills:
        trials = min(args.batch, args.fills - done)
        batch_rejects, batch_fullest = fill(rng, trials, args.buckets, args.ways, args.orders)
        rejects += int(batch_rejects.sum())
        fills_rejected += int((batch_rejects > 0).sum())
        fullest += np.bincount(batch_fullest, minlength=args.ways + 1)
        done += trials

    print(f"{done} fills of {args.orders} keys into 2 x {args.buckets} buckets of {args.ways} ways")
    print(f"BOOK_FULL rejects: {rejects}, fills with a reject: {fills_rejected}")
    for keys, count in enumerate(fullest):
        if count:
            print(f"fullest bucket {keys} keys: {count} fills")
    if fills_rejected == 0:
        print(f"probability of a reject per fill below {3 / done:.1e} (95% confidence)")
    else:
        print(f"probability of a reject per fill about {fills_rejected / done:.1e}")


if __name__ == "__main__":
    main()
