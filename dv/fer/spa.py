"""Layered floating-point sum-product decoder for a QC-LDPC code image."""

import numpy as np

CLIP = 30.0


def phi(x):
    x = np.clip(x, 1e-12, CLIP)
    return -np.log(np.tanh(0.5 * x))


class LayeredSumProduct:
    """Sum-product in the layer and column order of the schedule, float64 throughout."""

    def __init__(self, image):
        word0 = image[0x000]
        self.z = 256 if word0 & 1 else 128
        self.mb = (word0 >> 8) & 0x1F
        self.nb = (word0 >> 16) & 0xFF
        count = image[0x001] & 0x3FF
        lanes = np.arange(self.z)
        self.layers = []
        columns, shifts = [], []
        for i in range(count):
            word = image[0x800 + i]
            columns.append((word >> 8) & 0xFF)
            shifts.append(word & 0xFF)
            if (word >> 23) & 1:
                index = np.array([c * self.z + ((lanes + s) % self.z)
                                  for c, s in zip(columns, shifts)])
                self.layers.append(index)
                columns, shifts = [], []
        self.n = self.nb * self.z

    def syndrome_zero(self, posterior):
        hard = posterior < 0
        return all(not np.any(np.logical_xor.reduce(hard[index], axis=0))
                   for index in self.layers)

    def decode(self, llr, iterations):
        posterior = np.asarray(llr, dtype=np.float64).copy()
        messages = [np.zeros(index.shape) for index in self.layers]
        for iteration in range(1, iterations + 1):
            for layer, index in enumerate(self.layers):
                q = posterior[index] - messages[layer]
                magnitude = phi(np.abs(q))
                negative = q < 0
                total = magnitude.sum(axis=0)
                sign = np.logical_xor.reduce(negative, axis=0)
                extrinsic = phi(total - magnitude)
                flip = np.logical_xor(sign, negative)
                message = np.where(flip, -extrinsic, extrinsic)
                messages[layer] = message
                posterior[index] = q + message
            if self.syndrome_zero(posterior):
                return (posterior < 0).astype(np.uint8), True, iteration
        return (posterior < 0).astype(np.uint8), False, iterations
