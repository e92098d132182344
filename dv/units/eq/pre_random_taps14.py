"""PRE of the random equalizer test at 14 taps."""

from eq_stim import arguments
from pre_random import random_case

if __name__ == "__main__":
    random_case(arguments(), 14)
