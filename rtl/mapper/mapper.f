// mapper unit sources
