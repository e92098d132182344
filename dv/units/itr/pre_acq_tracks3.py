"""PRE of the itr_acq_tracks3 test: scene 1 with three tracks per lane, so slot 3 carries no track."""

from pre_acq import main

if __name__ == "__main__":
    main(tracks_per_lane=3)
