# Transaction models of the scan delivery and memory repair halves
