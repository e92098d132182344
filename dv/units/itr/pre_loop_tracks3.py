"""PRE of the itr_loop_tracks3 test: the random loop case with three tracks per lane."""

from itr_stim import arguments
from pre_loop import random_loop_case

if __name__ == "__main__":
    random_loop_case(arguments(), tracks_per_lane=3)
