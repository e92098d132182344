"""PRE of the itr_tracks3 test: the random case with three tracks per lane, so slot 3 carries no track."""

from itr_stim import arguments
from pre_random import random_case

if __name__ == "__main__":
    random_case(arguments(), tracks_per_lane=3)
