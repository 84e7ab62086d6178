// Adaptive notches, in the builds that have them
front/jnd_notch_section.v
front/jnd_notch.v
